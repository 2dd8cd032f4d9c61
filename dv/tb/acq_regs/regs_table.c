/* Register table of the acquisition C header, read by the testbench through DPI. */
#include "../../../sw/nen_acq_regs.h"
#include "../../common/nen_reg_table.h"

#define ENTRY(n) {#n, NEN_ACQ_REG_##n, NEN_ACQ_REG_##n##_ACCESS, NEN_ACQ_REG_##n##_RESET, NEN_ACQ_REG_##n##_MASK},

#ifdef __cplusplus
extern "C" {
#endif

static const nen_reg_entry_t table[] = {NEN_ACQ_REGISTERS(ENTRY)};

int acq_reg_count(void) { return (int)(sizeof table / sizeof table[0]); }
NEN_REG_TABLE_ACCESSORS(acq_reg, table)
unsigned acq_base(void) { return NEN_ACQ_BASE; }
unsigned acq_queue_depth(void) { return NEN_ACQ_QUEUE_DEPTH; }

/* Field macros of the header, so that a wrong shift fails here. */
unsigned acq_job_ctrl(unsigned tag, unsigned band, unsigned capture, unsigned half, unsigned log2_points,
                      unsigned coherent, unsigned noncoherent, unsigned shift) {
  return NEN_ACQ_JOB_TAG(tag) | NEN_ACQ_JOB_BAND(band) | NEN_ACQ_JOB_CAPTURE(capture) |
         (half ? NEN_ACQ_JOB_HALF : 0u) | NEN_ACQ_JOB_LOG2_POINTS(log2_points) |
         NEN_ACQ_JOB_COHERENT(coherent) | NEN_ACQ_JOB_NONCOHERENT(noncoherent) |
         NEN_ACQ_JOB_REQUANT_SHIFT(shift);
}
unsigned acq_search(unsigned bins, unsigned threshold) {
  return NEN_ACQ_SEARCH_BINS(bins) | NEN_ACQ_SEARCH_THRESHOLD(threshold);
}
unsigned acq_code_length(unsigned chips, unsigned base, unsigned memory) {
  return NEN_ACQ_CODE_CHIPS(chips) | NEN_ACQ_CODE_MEMORY_BASE(base) | (memory ? NEN_ACQ_CODE_MEMORY : 0u);
}
unsigned acq_status_queued(unsigned v) { return NEN_ACQ_STATUS_QUEUED(v); }
unsigned acq_status_running(unsigned v) { return (v & NEN_ACQ_STATUS_RUNNING) != 0u; }
unsigned acq_status_phase(unsigned v) { return NEN_ACQ_STATUS_PHASE(v); }
unsigned acq_status_tag(unsigned v) { return NEN_ACQ_STATUS_TAG(v); }
unsigned acq_result_tag(unsigned v) { return NEN_ACQ_RESULT_TAG(v); }
unsigned acq_result_status(unsigned v) { return NEN_ACQ_RESULT_STATUS(v); }

#ifdef __cplusplus
}
#endif
