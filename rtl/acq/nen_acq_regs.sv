// Register block of the acquisition unit with the staged job, the job queue and the interrupt.
module nen_acq_regs
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    localparam int unsigned Bands = CFG.bands
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  axil_req_t                     axil_req_i,
    output axil_rsp_t                     axil_rsp_o,
    output logic                          irq_o,
    // job queue head
    output logic                          job_valid_o,
    input  logic                          job_pop_i,
    output acq_entry_t                    job_o,
    input  logic        [      Bands-1:0] band_reset_i,
    // running job
    input  logic                          running_i,
    input  acq_phase_e                    phase_i,
    input  logic        [AcqTagWidth-1:0] running_tag_i,
    // result record handed over
    input  logic                          result_i,
    input  logic        [AcqTagWidth-1:0] result_tag_i,
    input  acq_status_e                   result_status_i,
    input  logic                          result_detected_i
);

  localparam int unsigned Depth = CFG.acq_queue_depth;
  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned MaxPoints = CFG.snapshot_samples;
  localparam int unsigned MaxLog2 = acq_max_log2(CFG);

  typedef logic [AddrWidth-1:0] addr_t;

  localparam addr_t RegJobCtrl = 16'h0000;
  localparam addr_t RegJobBlockLo = 16'h0004;
  localparam addr_t RegJobBlockHi = 16'h0008;
  localparam addr_t RegMixStep = 16'h000C;
  localparam addr_t RegResampleStep = 16'h0010;
  localparam addr_t RegCodeStep = 16'h0014;
  localparam addr_t RegDopplerStart = 16'h0018;
  localparam addr_t RegDopplerStep = 16'h001C;
  localparam addr_t RegSearch = 16'h0020;
  localparam addr_t RegStartChip = 16'h0024;
  localparam addr_t RegCodeG1Taps = 16'h0028;
  localparam addr_t RegCodeG1Init = 16'h002C;
  localparam addr_t RegCodeG2Taps = 16'h0030;
  localparam addr_t RegCodeG2Init = 16'h0034;
  localparam addr_t RegCodeLength = 16'h0038;
  localparam addr_t RegPush = 16'h0040;
  localparam addr_t RegStatus = 16'h0044;
  localparam addr_t RegJobsDone = 16'h0048;
  localparam addr_t RegIrqStatus = 16'h004C;
  localparam addr_t RegIrqEnable = 16'h0050;
  localparam addr_t RegLastResult = 16'h0054;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqSources = 2;

  // ==========================================================================
  // BUS
  // ==========================================================================
  axil_req_t        axil_req;
  logic             req_valid;
  logic             req_write;
  addr_t            req_addr;
  logic      [31:0] req_wdata;
  logic             req_illegal;
  logic             req_error;
  logic      [31:0] req_rdata;

  // The block decodes the low 16 bits, so the window base above them is dropped here.
  always_comb begin
    axil_req = axil_req_i;
    axil_req.aw_addr = AxilAddrWidth'(axil_req_i.aw_addr[AddrWidth-1:0]);
    axil_req.ar_addr = AxilAddrWidth'(axil_req_i.ar_addr[AddrWidth-1:0]);
  end

  nen_regs_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .ADDR_WIDTH(AddrWidth)
  ) u_axil (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp_o),
      .reg_valid_o  (req_valid),
      .reg_write_o  (req_write),
      .reg_addr_o   (req_addr),
      .reg_wdata_o  (req_wdata),
      .reg_illegal_o(req_illegal),
      .reg_done_i   (req_valid),
      .reg_error_i  (req_error),
      .reg_rdata_i  (req_rdata)
  );

  // ==========================================================================
  // STAGED JOB
  // ==========================================================================
  acq_job_t stage_q;
  logic [IrqSources-1:0] irq_status_q;
  logic [IrqSources-1:0] irq_enable_q;
  logic [31:0] jobs_done_q;
  logic [AcqTagWidth-1:0] last_tag_q;
  acq_status_e last_status_q;
  logic last_detected_q;

  // LEGALITY
  logic [2*AcqSumCountWidth-1:0] sums;
  logic [2*AcqSumCountWidth+AcqMaxLog2-1:0] stage_points;
  logic replica_too_long;
  logic legal;

  assign sums = (2 * AcqSumCountWidth)'(stage_q.coherent) * stage_q.noncoherent;
  assign stage_points = (2 * AcqSumCountWidth + AcqMaxLog2)'(sums) << stage_q.log2_points;

  always_comb begin
    legal = 1'b1;
    if (32'(stage_q.band) >= Bands) legal = 1'b0;
    if (stage_q.capture == 2'd3) legal = 1'b0;
    if (stage_q.resample_step < 32'h0001_0000) legal = 1'b0;
    if (stage_q.log2_points < 4'(AcqMinLog2) || stage_q.log2_points > 4'(MaxLog2)) legal = 1'b0;
    if (stage_q.coherent == '0 || stage_q.coherent > 6'(AcqMaxSums)) legal = 1'b0;
    if (stage_q.noncoherent == '0 || stage_q.noncoherent > 6'(AcqMaxSums)) legal = 1'b0;
    if (stage_q.code.length == '0 || stage_q.start_chip >= stage_q.code.length) legal = 1'b0;
    if (stage_q.code_step == '0) legal = 1'b0;
    if (stage_q.bin_count == '0 || stage_q.bin_count > 7'(AcqMaxBins)) legal = 1'b0;
    if (32'(stage_points) > MaxPoints) legal = 1'b0;
    if (replica_too_long) legal = 1'b0;
  end

  // REPLICA SPAN
  // With L = 2^k, (L - 1) code_step >= length 2^32 is the same test as code_step 2^k >= {length,
  // code_step}, so a shift and a compare replace the multiply.
  // The result trails the staging registers by two cycles. The slave serves one transaction at a
  // time, so a push executes at least four cycles after the last staging write and never sees a
  // stale result.
  localparam int unsigned SpanWidth = CodeChipWidth + AcqPhaseWidth;

  logic [AcqLog2Width-1:0] span_log2;
  logic [SpanWidth-1:0] span_q;
  logic span_above_q;
  logic span_equal_q;
  logic span_low_reached_q;

  assign span_log2 = stage_q.log2_points - AcqLog2Width'(stage_q.half);

  // reset to the all-zero staged job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
      span_above_q <= 1'b0;
      span_equal_q <= 1'b1;
      span_low_reached_q <= 1'b1;
    end else begin
      span_q <= SpanWidth'(stage_q.code_step) << span_log2;
      span_above_q <= span_q[SpanWidth-1:AcqPhaseWidth] > stage_q.code.length;
      span_equal_q <= span_q[SpanWidth-1:AcqPhaseWidth] == stage_q.code.length;
      span_low_reached_q <= span_q[AcqPhaseWidth-1:0] >= stage_q.code_step;
    end
  end

  assign replica_too_long = span_above_q || (span_equal_q && span_low_reached_q);

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  acq_entry_t [Depth-1:0] queue_q;
  logic [SlotWidth-1:0] head_q;
  logic [LevelWidth-1:0] level_q;
  logic push;
  logic push_refused;
  logic pop;
  logic [SlotWidth-1:0] tail;

  // slot a number of steps after a slot, around the ring of Depth entries
  function automatic logic [SlotWidth-1:0] slot_after(logic [SlotWidth-1:0] slot,
                                                      logic [LevelWidth-1:0] steps);
    logic [LevelWidth:0] sum;
    sum = (LevelWidth + 1)'(slot) + (LevelWidth + 1)'(steps);
    return (sum >= (LevelWidth + 1)'(Depth)) ? SlotWidth'(sum - (LevelWidth + 1)'(Depth)) :
        SlotWidth'(sum);
  endfunction

  assign pop = job_pop_i && job_valid_o;
  assign tail = slot_after(head_q, level_q);
  assign push_refused = (32'(level_q) == Depth) || !legal;
  assign push = req_valid && req_write && !req_illegal && (req_addr == RegPush) && !push_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      level_q <= '0;
    end else begin
      if (pop) begin
        head_q <= slot_after(head_q, LevelWidth'(1));
      end
      level_q <= level_q + LevelWidth'(push) - LevelWidth'(pop);
    end
  end

  // A band reset marks the queued capture jobs of its band. A job pushed in the same cycle is not marked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (queue_q[e].job.capture != CaptureReuse && band_reset_i[queue_q[e].job.band]) begin
          queue_q[e].band_reset <= 1'b1;
        end
      end
      if (push) begin
        queue_q[tail].job <= stage_q;
        queue_q[tail].band_reset <= 1'b0;
      end
    end
  end

  assign job_valid_o = level_q != '0;
  assign job_o = queue_q[head_q];

  // ==========================================================================
  // READ AND WRITE DECODE
  // ==========================================================================
  logic [LevelWidth-1:0] waiting;

  assign waiting = level_q;

  always_comb begin
    req_rdata = '0;
    req_error = 1'b0;
    unique case (req_addr)
      RegJobCtrl:
      req_rdata = {
        stage_q.requant_shift,
        stage_q.noncoherent,
        stage_q.coherent,
        stage_q.log2_points,
        stage_q.half,
        stage_q.capture,
        stage_q.band,
        stage_q.tag
      };
      RegJobBlockLo: req_rdata = stage_q.block[31:0];
      RegJobBlockHi: req_rdata = 32'(stage_q.block[BlockNumWidth-1:32]);
      RegMixStep: req_rdata = stage_q.mix_step;
      RegResampleStep: req_rdata = stage_q.resample_step;
      RegCodeStep: req_rdata = stage_q.code_step;
      RegDopplerStart: req_rdata = stage_q.doppler_start;
      RegDopplerStep: req_rdata = stage_q.doppler_step;
      RegSearch: req_rdata = {stage_q.threshold, 9'b0, stage_q.bin_count};
      RegStartChip: req_rdata = 32'(stage_q.start_chip);
      RegCodeG1Taps: req_rdata = {2'b0, stage_q.code.g1_output, 2'b0, stage_q.code.g1_feedback};
      RegCodeG1Init: req_rdata = {stage_q.code.g1_restart, 2'b0, stage_q.code.g1_init};
      RegCodeG2Taps: req_rdata = {2'b0, stage_q.code.g2_output, 2'b0, stage_q.code.g2_feedback};
      RegCodeG2Init: req_rdata = {stage_q.code.g2_restart, 2'b0, stage_q.code.g2_init};
      RegCodeLength:
      req_rdata = {stage_q.code.source, 3'b0, stage_q.code.memory_base, stage_q.code.length};
      RegPush: req_error = !req_write || push_refused;
      RegStatus: begin
        req_rdata = {16'b0, running_tag_i, 2'b0, phase_i, running_i, 3'(waiting)};
        req_error = req_write;
      end
      RegJobsDone: begin
        req_rdata = jobs_done_q;
        req_error = req_write;
      end
      RegIrqStatus: req_rdata = 32'(irq_status_q);
      RegIrqEnable: req_rdata = 32'(irq_enable_q);
      RegLastResult: begin
        req_rdata = {20'b0, last_detected_q, last_status_q, last_tag_q};
        req_error = req_write;
      end
      default: req_error = 1'b1;
    endcase
    if (req_illegal) begin
      req_error = 1'b1;
    end
  end

  logic write_ok;
  assign write_ok = req_valid && req_write && !req_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      irq_enable_q <= '0;
    end else begin
      // fields that no register sets
      stage_q.code.secondary_base <= '0;
      stage_q.code.secondary_length <= '0;
      stage_q.code.subcarrier <= '0;
      if (write_ok) begin
        unique case (req_addr)
          RegJobCtrl: begin
            stage_q.tag <= req_wdata[7:0];
            stage_q.band <= req_wdata[8];
            stage_q.capture <= acq_capture_e'(req_wdata[10:9]);
            stage_q.half <= req_wdata[11];
            stage_q.log2_points <= req_wdata[15:12];
            stage_q.coherent <= req_wdata[21:16];
            stage_q.noncoherent <= req_wdata[27:22];
            stage_q.requant_shift <= req_wdata[31:28];
          end
          RegJobBlockLo: stage_q.block[31:0] <= req_wdata;
          RegJobBlockHi: stage_q.block[BlockNumWidth-1:32] <= req_wdata[BlockNumWidth-33:0];
          RegMixStep: stage_q.mix_step <= req_wdata;
          RegResampleStep: stage_q.resample_step <= req_wdata;
          RegCodeStep: stage_q.code_step <= req_wdata;
          RegDopplerStart: stage_q.doppler_start <= req_wdata;
          RegDopplerStep: stage_q.doppler_step <= req_wdata;
          RegSearch: begin
            stage_q.bin_count <= req_wdata[6:0];
            stage_q.threshold <= req_wdata[31:16];
          end
          RegStartChip: stage_q.start_chip <= req_wdata[15:0];
          RegCodeG1Taps: begin
            stage_q.code.g1_feedback <= req_wdata[13:0];
            stage_q.code.g1_output   <= req_wdata[29:16];
          end
          RegCodeG1Init: begin
            stage_q.code.g1_init <= req_wdata[13:0];
            stage_q.code.g1_restart <= req_wdata[31:16];
          end
          RegCodeG2Taps: begin
            stage_q.code.g2_feedback <= req_wdata[13:0];
            stage_q.code.g2_output   <= req_wdata[29:16];
          end
          RegCodeG2Init: begin
            stage_q.code.g2_init <= req_wdata[13:0];
            stage_q.code.g2_restart <= req_wdata[31:16];
          end
          RegCodeLength: begin
            stage_q.code.length <= req_wdata[15:0];
            stage_q.code.memory_base <= req_wdata[27:16];
            stage_q.code.source <= code_source_e'(req_wdata[31]);
          end
          RegIrqEnable: irq_enable_q <= req_wdata[IrqSources-1:0];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // RESULTS AND INTERRUPT
  // ==========================================================================
  logic [IrqSources-1:0] irq_set;
  logic [IrqSources-1:0] irq_clear;

  assign irq_set[IrqDone] = result_i;
  assign irq_set[IrqError] = result_i && (result_status_i != AcqDone);
  assign irq_clear = (write_ok && req_addr == RegIrqStatus) ? req_wdata[IrqSources-1:0] : '0;

  // A result in the cycle of the clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      jobs_done_q <= '0;
      last_tag_q <= '0;
      last_status_q <= AcqDone;
      last_detected_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (result_i) begin
        jobs_done_q <= jobs_done_q + 1'b1;
        last_tag_q <= result_tag_i;
        last_status_q <= result_status_i;
        last_detected_q <= result_detected_i;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  LevelBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_q) <= Depth);

  PopValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_pop_i |-> job_valid_o);

  PushRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> 32'(level_q) < Depth || pop);

  PushLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> legal);

  QueuedLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o |-> job_o.job.bin_count != '0 && job_o.job.coherent != '0 &&
      job_o.job.noncoherent != '0 && job_o.job.capture != 2'd3);

  // the span rule as written, with the multiply
  function automatic bit span_refused(logic [AcqLog2Width-1:0] log2_points, logic half,
                                      logic [AcqPhaseWidth-1:0] code_step,
                                      logic [CodeChipWidth-1:0] length);
    longint unsigned lags = longint'(1) << (int'(log2_points) - int'(half));
    return (lags - 1) * longint'(code_step) >= (longint'(length) << AcqPhaseWidth);
  endfunction

  logic push_request;
  logic stage_span_refused;

  assign push_request = req_valid && req_write && !req_illegal && req_addr == RegPush;
  assign stage_span_refused = span_refused(
      stage_q.log2_points, stage_q.half, stage_q.code_step, stage_q.code.length
  );

  ReplicaCheckSettled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_request && stage_q.log2_points >= 4'(AcqMinLog2) |->
      replica_too_long == stage_span_refused);

  QueuedReplicaInPeriod :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> !span_refused(
      job_o.job.log2_points, job_o.job.half, job_o.job.code_step, job_o.job.code.length
  ));

  ReuseNeverReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && job_o.band_reset |-> job_o.job.capture != CaptureReuse);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
