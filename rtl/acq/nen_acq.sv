// Acquisition unit: job queue, snapshot capture, FFT code-phase search over Doppler bins and result records.
module nen_acq
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    parameter type ring_req_t = nen_pkg::ring_rd_req_t,
    parameter type ring_rsp_t = nen_pkg::ring_rd_rsp_t,
    parameter type code_req_t = nen_pkg::code_ram_req_t,
    parameter type code_rsp_t = nen_pkg::code_ram_rsp_t,
    localparam int unsigned Bands = CFG.bands,
    localparam int unsigned SnapAddrWidth = acq_snap_addr_width(CFG)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  axil_req_t              axil_req_i,
    output axil_rsp_t              axil_rsp_o,
    output logic                   irq_o,
    output ring_req_t  [Bands-1:0] ring_req_o,
    input  ring_rsp_t  [Bands-1:0] ring_rsp_i,
    output logic       [Bands-1:0] hold_valid_o,
    output block_num_t [Bands-1:0] hold_block_o,
    input  logic       [Bands-1:0] published_valid_i,
    input  block_num_t [Bands-1:0] published_block_i,
    input  logic       [Bands-1:0] band_reset_i,
    output logic                   code_req_valid_o,
    input  logic                   code_req_ready_i,
    output code_req_t              code_req_o,
    input  code_rsp_t              code_rsp_i,
    output logic                   rec_valid_o,
    input  logic                   rec_ready_i,
    output record_t                rec_o
);

  typedef enum logic [2:0] {
    JobIdle,
    JobCapture,
    JobSearch,
    JobRecordStart,
    JobRecord
  } job_state_e;

  job_state_e                             state_q;
  acq_job_t                               job_q;
  logic          [AcqPointCountWidth-1:0] points_q;
  acq_snapshot_t                          snapshot_q;
  acq_status_e                            status_q;
  logic                                   captured_q;
  logic          [AcqPointCountWidth-1:0] captured_points_q;
  sample_index_t                          index_q;
  rec_flags_t                             flags_q;
  logic          [                  31:0] cycles_q;
  logic                                   counting_q;

  // ==========================================================================
  // REGISTERS AND QUEUE
  // ==========================================================================
  logic                                   job_valid;
  logic                                   job_pop;
  acq_entry_t                             entry;
  acq_phase_e                             phase;
  logic                                   result;
  logic                                   detected;
  logic          [AcqPointCountWidth-1:0] entry_points;

  nen_acq_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axil_req_i       (axil_req_i),
      .axil_rsp_o       (axil_rsp_o),
      .irq_o            (irq_o),
      .job_valid_o      (job_valid),
      .job_pop_i        (job_pop),
      .job_o            (entry),
      .band_reset_i     (band_reset_i),
      .running_i        (state_q != JobIdle),
      .phase_i          (phase),
      .running_tag_i    ((state_q != JobIdle) ? job_q.tag : '0),
      .result_i         (result),
      .result_tag_i     (job_q.tag),
      .result_status_i  (status_q),
      .result_detected_i(detected)
  );

  assign entry_points = AcqPointCountWidth'(acq_points(entry.job));
  assign job_pop = (state_q == JobIdle) && job_valid;

  // ==========================================================================
  // CAPTURE
  // ==========================================================================
  logic                                       capture_start;
  logic                                       capture_waiting;
  logic                                       capturing;
  logic                                       capture_done;
  acq_capture_result_t                        capture_result;
  logic                                       invalidate;
  logic                                       snap_we;
  logic                [   SnapAddrWidth-1:0] snap_addr;
  logic                [AcqSnapWordWidth-1:0] snap_wdata;

  assign capture_start = job_pop && !entry.band_reset && (entry.job.capture != CaptureReuse);

  nen_acq_capture #(
      .CFG       (CFG),
      .ring_req_t(ring_req_t),
      .ring_rsp_t(ring_rsp_t)
  ) u_capture (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (capture_start),
      .job_i            (entry.job),
      .points_i         (entry_points),
      .waiting_o        (capture_waiting),
      .capturing_o      (capturing),
      .done_o           (capture_done),
      .result_o         (capture_result),
      .invalidate_o     (invalidate),
      .ring_req_o       (ring_req_o),
      .ring_rsp_i       (ring_rsp_i),
      .hold_valid_o     (hold_valid_o),
      .hold_block_o     (hold_block_o),
      .published_valid_i(published_valid_i),
      .published_block_i(published_block_i),
      .band_reset_i     (band_reset_i),
      .snap_we_o        (snap_we),
      .snap_addr_o      (snap_addr),
      .snap_wdata_o     (snap_wdata)
  );

  // ==========================================================================
  // SEARCH
  // ==========================================================================
  logic                               search_start;
  logic                               search_done;
  acq_bin_peak_t                      best;
  logic           [  AcqBinWidth-1:0] best_bin;
  logic           [AcqNoiseWidth-1:0] noise;
  logic                               read_table;
  logic           [  AcqBinWidth-1:0] read_bin;
  acq_bin_entry_t                     read_entry;
  logic                               reuse_ok;

  assign reuse_ok = snapshot_q.valid && (snapshot_q.points >= entry_points);
  assign search_start = (job_pop && !entry.band_reset && entry.job.capture == CaptureReuse && reuse_ok) ||
      ((state_q == JobCapture) && capture_done && capture_result.status == AcqDone);

  nen_acq_search #(
      .CFG       (CFG),
      .code_req_t(code_req_t),
      .code_rsp_t(code_rsp_t)
  ) u_search (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (search_start),
      .job_i           ((state_q == JobIdle) ? entry.job : job_q),
      .points_i        (points_q),
      .done_o          (search_done),
      .snap_we_i       (snap_we),
      .snap_addr_i     (snap_addr),
      .snap_wdata_i    (snap_wdata),
      .code_req_valid_o(code_req_valid_o),
      .code_req_ready_i(code_req_ready_i),
      .code_req_o      (code_req_o),
      .code_rsp_i      (code_rsp_i),
      .best_o          (best),
      .best_bin_o      (best_bin),
      .noise_o         (noise),
      .read_i          (read_table),
      .read_bin_i      (read_bin),
      .read_entry_o    (read_entry)
  );

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  logic record_busy;

  nen_acq_record u_record (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (state_q == JobRecordStart),
      .job_i       (job_q),
      .status_i    (status_q),
      .captured_i  (captured_q),
      .points_i    (captured_points_q),
      .index_i     (index_q),
      .flags_i     (flags_q),
      .cycles_i    (cycles_q),
      .busy_o      (record_busy),
      .best_i      (best),
      .best_bin_i  (best_bin),
      .noise_i     (noise),
      .read_o      (read_table),
      .read_bin_o  (read_bin),
      .read_entry_i(read_entry),
      .rec_valid_o (rec_valid_o),
      .rec_ready_i (rec_ready_i),
      .rec_o       (rec_o),
      .result_o    (result),
      .detected_o  (detected)
  );

  // ==========================================================================
  // JOB CONTROL
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JobIdle;
      job_q <= '0;
      points_q <= '0;
      status_q <= AcqDone;
      captured_q <= 1'b0;
      captured_points_q <= '0;
      index_q <= '0;
      flags_q <= '0;
    end else begin
      unique case (state_q)
        JobIdle: begin
          if (job_pop) begin
            job_q <= entry.job;
            points_q <= entry_points;
            status_q <= AcqDone;
            captured_q <= 1'b0;
            captured_points_q <= '0;
            index_q <= '0;
            flags_q <= '0;
            flags_q.band <= entry.job.band;
            if (entry.band_reset) begin
              // a queued capture whose band was reset, with its start block if it named one
              status_q <= AcqBandReset;
              if (entry.job.capture == CaptureNamed) begin
                index_q <= {entry.job.block, BlockOffsetWidth'(0)};
              end
              state_q <= JobRecordStart;
            end else if (entry.job.capture == CaptureReuse) begin
              if (reuse_ok) begin
                index_q <= snapshot_q.index;
                flags_q <= snapshot_q.flags;
                state_q <= JobSearch;
              end else begin
                status_q <= AcqNoSnapshot;
                state_q  <= JobRecordStart;
              end
            end else begin
              state_q <= JobCapture;
            end
          end
        end

        JobCapture: begin
          if (capture_done) begin
            status_q <= capture_result.status;
            index_q <= capture_result.index;
            flags_q <= capture_result.flags;
            captured_points_q <= capture_result.points;
            captured_q <= capture_result.status == AcqDone;
            state_q <= (capture_result.status == AcqDone) ? JobSearch : JobRecordStart;
          end
        end

        JobSearch: begin
          if (search_done) begin
            state_q <= JobRecordStart;
          end
        end

        JobRecordStart: begin
          state_q <= JobRecord;
        end

        JobRecord: begin
          if (!record_busy) begin
            state_q <= JobIdle;
          end
        end

        default: state_q <= JobIdle;
      endcase
    end
  end

  // SNAPSHOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (invalidate) begin
      snapshot_q.valid <= 1'b0;
    end else if ((state_q == JobCapture) && capture_done && capture_result.status == AcqDone) begin
      snapshot_q.valid  <= 1'b1;
      snapshot_q.points <= capture_result.points;
      snapshot_q.index  <= capture_result.index;
      snapshot_q.flags  <= capture_result.flags;
    end
  end

  // SEARCH CYCLES
  // Counted from the search start up to the cycle in which the result record is first offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q   <= '0;
      counting_q <= 1'b0;
    end else if (search_start) begin
      cycles_q   <= '0;
      counting_q <= 1'b1;
    end else if (counting_q) begin
      cycles_q <= cycles_q + 1'b1;
      if (result) begin
        counting_q <= 1'b0;
      end
    end
  end

  always_comb begin
    phase = PhaseIdle;
    if (state_q == JobCapture) begin
      phase = capture_waiting ? PhaseWaiting : PhaseCapture;
    end else if (state_q != JobIdle) begin
      phase = PhaseSearch;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ConfigLegal :
  assert property (@(posedge clk_i) acq_cfg_legal(CFG));

  CaptureOnlyInJob :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capturing || capture_waiting |-> state_q == JobCapture);

  SearchNotDuringCapture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_start |-> !capturing);

  RecordHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  OneResultPerJob :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result |-> state_q == JobRecord);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
