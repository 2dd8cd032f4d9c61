// Jobs, outcomes and widths of the acquisition unit.
package nen_acq_pkg;

  import nen_pkg::*;

  // Constants serve every sub-unit, so a single build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // WIDTHS
  // ==========================================================================

  localparam int unsigned AcqTagWidth = 8;
  localparam int unsigned AcqLog2Width = 4;
  localparam int unsigned AcqSumCountWidth = 6;  // coherent and non-coherent counts
  localparam int unsigned AcqBinWidth = 7;
  localparam int unsigned AcqThresholdWidth = 16;
  localparam int unsigned AcqShiftWidth = 4;
  localparam int unsigned AcqPhaseWidth = 32;  // 2^-32 cycle or chip

  localparam int unsigned AcqMinLog2 = 10;
  localparam int unsigned AcqMaxLog2 = 13;  // largest size the job and record fields carry
  localparam int unsigned AcqMaxBins = 64;
  localparam int unsigned AcqMaxSums = 32;
  localparam int unsigned AcqListEntries = 6;  // top-ranked lags kept per bin
  localparam int unsigned AcqNearLags = 2;  // neighbourhood of a peak, each side

  localparam int unsigned AcqLagWidth = AcqMaxLog2;  // lag or point of a block
  localparam int unsigned AcqSnapWidth = 15;  // point of the snapshot
  localparam int unsigned AcqPointCountWidth = AcqSnapWidth + 1;

  localparam int unsigned AcqWipeWidth = 8;  // rotated point, quarter units
  localparam int unsigned AcqFftWidth = 24;  // FFT rails
  localparam int unsigned AcqSpecWidth = 16;  // stored code spectrum rails
  localparam int unsigned AcqSpecScaleLog2 = AcqSpecWidth - 1;  // replica points times N
  localparam int unsigned AcqCohWidth = 20;  // coherent sum rails
  localparam int unsigned AcqPowerWidth = 38;  // non-coherent sum
  localparam int unsigned AcqNoiseWidth = 64;
  localparam int unsigned AcqCaptureSumWidth = 24;  // integrate-and-dump rails

  localparam int unsigned AcqSnapWordPoints = 32;  // snapshot points per RAM word
  localparam int unsigned AcqSnapWordWidth = AcqSnapWordPoints * 8;

  // ==========================================================================
  // SIZES FROM THE CONFIGURATION
  // ==========================================================================
  // The transforms, the code spectrum and both sums hold CFG.fft_max_points points, and the
  // snapshot holds CFG.snapshot_samples. Fields seen at the ports keep the widths above.

  /* verilator lint_off UNUSEDSIGNAL */  // each reads one field of the configuration
  function automatic int unsigned acq_max_log2(nen_cfg_t cfg);
    return $clog2(cfg.fft_max_points);
  endfunction

  function automatic int unsigned acq_snap_words(nen_cfg_t cfg);
    return cfg.snapshot_samples / AcqSnapWordPoints;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned acq_snap_addr_width(nen_cfg_t cfg);
    return (acq_snap_words(cfg) > 1) ? $clog2(acq_snap_words(cfg)) : 1;
  endfunction

  // a legal configuration: a power of two from 2^AcqMinLog2 to 2^AcqMaxLog2 points, and a snapshot
  // of whole RAM words that holds at least one block of the largest size
  /* verilator lint_off UNUSEDSIGNAL */  // only the acquisition sizes are checked
  function automatic bit acq_cfg_legal(nen_cfg_t cfg);
    return (cfg.fft_max_points == 2 ** acq_max_log2(cfg)) && (acq_max_log2(cfg) >= AcqMinLog2) &&
        (acq_max_log2(cfg) <= AcqMaxLog2) && (cfg.snapshot_samples % AcqSnapWordPoints == 0) &&
        (cfg.snapshot_samples >= cfg.fft_max_points) && (cfg.snapshot_samples <= 2 ** AcqSnapWidth);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // JOBS
  // ==========================================================================

  typedef enum logic [1:0] {
    CaptureNamed = 2'd0,
    CaptureNext  = 2'd1,
    CaptureReuse = 2'd2
  } acq_capture_e;

  typedef enum logic [2:0] {
    AcqDone       = 3'd0,
    AcqLate       = 3'd1,
    AcqBandReset  = 3'd2,
    AcqNoSnapshot = 3'd3
  } acq_status_e;

  typedef enum logic [1:0] {
    PhaseIdle    = 2'd0,
    PhaseWaiting = 2'd1,
    PhaseCapture = 2'd2,
    PhaseSearch  = 2'd3
  } acq_phase_e;

  typedef struct packed {
    logic [AcqTagWidth-1:0]          tag;
    logic                            band;
    acq_capture_e                    capture;
    block_num_t                      block;
    logic signed [AcqPhaseWidth-1:0] mix_step;
    logic [AcqPhaseWidth-1:0]        resample_step;
    logic [AcqShiftWidth-1:0]        requant_shift;
    logic [AcqLog2Width-1:0]         log2_points;
    logic                            half;
    logic [AcqSumCountWidth-1:0]     coherent;
    logic [AcqSumCountWidth-1:0]     noncoherent;
    code_cfg_t                       code;
    logic [CodeChipWidth-1:0]        start_chip;
    logic [AcqPhaseWidth-1:0]        code_step;
    logic signed [AcqPhaseWidth-1:0] doppler_start;
    logic signed [AcqPhaseWidth-1:0] doppler_step;
    logic [AcqBinWidth-1:0]          bin_count;
    logic [AcqThresholdWidth-1:0]    threshold;
  } acq_job_t;

  // queue entry
  typedef struct packed {
    acq_job_t job;
    logic     band_reset;  // its band was reset while it waited
  } acq_entry_t;

  // snapshot of the last capture
  typedef struct packed {
    logic                          valid;
    logic [AcqPointCountWidth-1:0] points;
    sample_index_t                 index;
    rec_flags_t                    flags;
  } acq_snapshot_t;

  // outcome of a capture
  typedef struct packed {
    acq_status_e                   status;
    sample_index_t                 index;
    rec_flags_t                    flags;
    logic [AcqPointCountWidth-1:0] points;
  } acq_capture_result_t;

  // peak of one bin
  typedef struct packed {
    logic [AcqPowerWidth-1:0] peak;
    logic [AcqLagWidth-1:0]   phase;
  } acq_bin_peak_t;

  // bin table entry: the peak and the largest sum outside its neighbourhood
  typedef struct packed {
    acq_bin_peak_t top;
    logic          second_valid;
    acq_bin_peak_t second;
  } acq_bin_entry_t;

  // points of a job: Ncoh * Nnc * N
  /* verilator lint_off UNUSEDSIGNAL */  // only the sums and the size are read
  function automatic logic [AcqPointCountWidth+AcqSumCountWidth*2-1:0] acq_points(acq_job_t job);
    return ((AcqPointCountWidth + AcqSumCountWidth * 2)'(job.coherent) * job.noncoherent) <<
        job.log2_points;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
