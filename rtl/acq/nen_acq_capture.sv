// Snapshot capture from a band ring with band mixing, integrate-and-dump resampling and requantization.
module nen_acq_capture
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type ring_req_t = nen_pkg::ring_rd_req_t,
    parameter type ring_rsp_t = nen_pkg::ring_rd_rsp_t,
    localparam int unsigned Bands = CFG.bands,
    localparam int unsigned SnapAddrWidth = acq_snap_addr_width(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // job
    input logic start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // search fields are not used here
    input acq_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [AcqPointCountWidth-1:0] points_i,  // T
    output logic waiting_o,
    output logic capturing_o,
    output logic done_o,
    output acq_capture_result_t result_o,
    output logic invalidate_o,  // snapshot contents are being replaced
    // rings
    output ring_req_t [Bands-1:0] ring_req_o,
    input ring_rsp_t [Bands-1:0] ring_rsp_i,
    output logic [Bands-1:0] hold_valid_o,
    output block_num_t [Bands-1:0] hold_block_o,
    input logic [Bands-1:0] published_valid_i,
    input block_num_t [Bands-1:0] published_block_i,
    input logic [Bands-1:0] band_reset_i,
    // snapshot RAM
    output logic snap_we_o,
    output logic [SnapAddrWidth-1:0] snap_addr_o,
    output logic [AcqSnapWordWidth-1:0] snap_wdata_o
);

  localparam int unsigned BandWidth = (Bands > 1) ? $clog2(Bands) : 1;
  localparam int unsigned SampleWidth = 8;
  localparam int unsigned SampleSelWidth = $clog2(RingWordSamples);
  localparam int unsigned WordsPerBlock = 1 << RingWordIndexWidth;
  localparam int unsigned RoundWidth = AcqCaptureSumWidth + 1;
  localparam int unsigned PackWidth = $clog2(AcqSnapWordPoints);

  typedef enum logic [2:0] {
    CaptureIdle,
    CaptureWait,   // for the start block to be published
    CaptureFirst,  // stream started, first word not yet seen
    CaptureRun,
    CaptureResult
  } capture_state_e;

  capture_state_e                          state_q;
  logic           [         BandWidth-1:0] band_q;
  logic                                    known_q;  // start block known
  block_num_t                              start_block_q;
  block_num_t                              block_q;  // block being read
  logic           [RingWordIndexWidth-1:0] word_count_q;  // words taken from block_q
  logic                                    need_start_q;  // stream of block_q not started
  logic signed    [     AcqPhaseWidth-1:0] mix_step_q;
  logic           [     AcqPhaseWidth-1:0] resample_step_q;
  logic           [     AcqShiftWidth-1:0] shift_q;
  logic           [AcqPointCountWidth-1:0] points_q;
  rec_flags_t                              flags_q;
  acq_status_e                             status_q;

  ring_rsp_t                               rsp;
  logic                                    published;
  logic                                    band_reset;
  logic                                    start_stream;
  logic                                    abort;

  assign rsp = ring_rsp_i[band_q];
  assign published = published_valid_i[band_q] && (published_block_i[band_q] >= block_q);
  assign band_reset = band_reset_i[band_q];
  assign abort = band_reset && (state_q inside {CaptureWait, CaptureFirst, CaptureRun});

  // ==========================================================================
  // SAMPLE ISSUE
  // ==========================================================================
  logic [     RingWordWidth-1:0] word_q;
  logic                          word_valid_q;
  logic [    SampleSelWidth-1:0] sample_sel_q;
  logic [     AcqPhaseWidth-1:0] mix_phase_q;
  logic [       AcqPhaseWidth:0] resample_q;  // accumulator after the next sample, with its carry
  logic [AcqPointCountWidth-1:0] carries_q;
  logic                          final_q;  // the next carry makes the last point
  logic                          issued_q;  // every point has its last sample
  logic                          issue;
  logic                          carry;
  logic                          last_issue;
  logic                          load;
  logic                          first_take;

  assign issue = (state_q == CaptureRun) && word_valid_q && !issued_q;
  // The carry of the next sample is kept ready in a register, so the pop does not wait for the adder.
  assign carry = resample_q[AcqPhaseWidth];
  assign last_issue = issue && carry && final_q;
  assign first_take = (state_q == CaptureFirst) && rsp.valid && !rsp.flags.overrun && !band_reset;
  assign load = first_take ||
      ((state_q == CaptureRun) && !issued_q && !last_issue && !need_start_q && rsp.valid &&
       (!word_valid_q || (issue && (&sample_sel_q))) && !band_reset);
  assign start_stream = ((state_q == CaptureWait) || ((state_q == CaptureRun) && need_start_q)) &&
      published && !band_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      sample_sel_q <= '0;
      mix_phase_q <= '0;
      resample_q <= '0;
      carries_q <= '0;
      final_q <= 1'b0;
      issued_q <= 1'b0;
    end else if (start_i) begin
      word_valid_q <= 1'b0;
      sample_sel_q <= '0;
      mix_phase_q <= '0;
      resample_q <= {1'b0, job_i.resample_step};
      carries_q <= '0;
      final_q <= 1'b0;
      issued_q <= 1'b0;
    end else if (abort) begin
      word_valid_q <= 1'b0;
    end else begin
      if (load) begin
        word_valid_q <= 1'b1;
        sample_sel_q <= '0;
      end else if (issue) begin
        sample_sel_q <= sample_sel_q + 1'b1;
        if (&sample_sel_q || last_issue) begin
          word_valid_q <= 1'b0;
        end
      end
      if (issue) begin
        mix_phase_q <= mix_phase_q + mix_step_q;
        resample_q  <= {1'b0, resample_q[AcqPhaseWidth-1:0]} + {1'b0, resample_step_q};
        if (carry) begin
          carries_q <= carries_q + 1'b1;
          final_q   <= (carries_q + AcqPointCountWidth'(2) == points_q);
        end
        if (last_issue) begin
          issued_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      word_q <= rsp.data;
    end
  end

  // ==========================================================================
  // MIX
  // ==========================================================================
  logic                           mixed_valid;
  logic signed [AcqWipeWidth-1:0] mixed_re;
  logic signed [AcqWipeWidth-1:0] mixed_im;
  logic                           mixed_carry;

  nen_acq_rot #(
      .SideWidth(1)
  ) u_mix (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (issue && !abort),
      .sample_i(sample_t'(word_q[SampleWidth*sample_sel_q+:SampleWidth])),
      .phase_i (mix_phase_q[AcqPhaseWidth-1-:8]),
      .side_i  (carry),
      .valid_o (mixed_valid),
      .re_o    (mixed_re),
      .im_o    (mixed_im),
      .side_o  (mixed_carry)
  );

  // ==========================================================================
  // INTEGRATE, DUMP AND REQUANTIZE
  // ==========================================================================
  logic signed [           AcqCaptureSumWidth-1:0] sum_re_q;
  logic signed [           AcqCaptureSumWidth-1:0] sum_im_q;
  logic signed [           AcqCaptureSumWidth-1:0] total_re;
  logic signed [           AcqCaptureSumWidth-1:0] total_im;
  logic                                            dump_q;
  logic signed [           AcqCaptureSumWidth-1:0] dump_re_q;
  logic signed [           AcqCaptureSumWidth-1:0] dump_im_q;
  logic                                            shifted_valid_q;
  logic signed [                   RoundWidth-1:0] shifted_re_q;
  logic signed [                   RoundWidth-1:0] shifted_im_q;
  logic signed [                   RoundWidth-1:0] round_term;
  logic        [           AcqPointCountWidth-1:0] written_q;
  logic        [SampleWidth*AcqSnapWordPoints-1:0] pack_q;
  logic        [              SampleRailWidth-1:0] point_re;
  logic        [              SampleRailWidth-1:0] point_im;
  logic                                            last_point;
  logic                                            live;

  // Samples still in the mixer after an abort are dropped here.
  assign live = (state_q == CaptureRun) && !band_reset;
  assign total_re = sum_re_q + AcqCaptureSumWidth'(mixed_re);
  assign total_im = sum_im_q + AcqCaptureSumWidth'(mixed_im);
  assign round_term = (shift_q == '0) ? '0 : RoundWidth'(1) << (shift_q - 1'b1);

  function automatic logic [SampleRailWidth-1:0] clamp(logic signed [RoundWidth-1:0] value);
    if (value > 7) return 4'd7;
    if (value < -8) return 4'b1000;
    return value[SampleRailWidth-1:0];
  endfunction

  assign point_re   = clamp(shifted_re_q);
  assign point_im   = clamp(shifted_im_q);
  assign last_point = live && shifted_valid_q && (written_q == points_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      dump_q <= 1'b0;
      shifted_valid_q <= 1'b0;
      written_q <= '0;
    end else if (!live) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      dump_q <= 1'b0;
      shifted_valid_q <= 1'b0;
      if (start_i) begin
        written_q <= '0;
      end
    end else begin
      if (mixed_valid) begin
        sum_re_q <= mixed_carry ? '0 : total_re;
        sum_im_q <= mixed_carry ? '0 : total_im;
      end
      dump_q <= mixed_valid && mixed_carry;
      shifted_valid_q <= dump_q;
      if (shifted_valid_q) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (live && mixed_valid && mixed_carry) begin
      dump_re_q <= total_re;
      dump_im_q <= total_im;
    end
    if (dump_q) begin
      shifted_re_q <= (RoundWidth'(dump_re_q) + round_term) >>> shift_q;
      shifted_im_q <= (RoundWidth'(dump_im_q) + round_term) >>> shift_q;
    end
    if (live && shifted_valid_q) begin
      pack_q[SampleWidth*written_q[PackWidth-1:0]+:SampleWidth] <= {point_im, point_re};
    end
  end

  // SNAPSHOT WRITE
  // The word goes out in the cycle after its last point is packed.
  logic snap_we_q;
  logic [SnapAddrWidth-1:0] snap_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_we_q   <= 1'b0;
      snap_addr_q <= '0;
    end else begin
      snap_we_q <= live && shifted_valid_q && (&written_q[PackWidth-1:0]);
      if (shifted_valid_q) begin
        snap_addr_q <= written_q[PackWidth+:SnapAddrWidth];
      end
    end
  end

  assign snap_we_o = snap_we_q;
  assign snap_addr_o = snap_addr_q;
  assign snap_wdata_o = pack_q;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic take;

  assign take = load && !first_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CaptureIdle;
      band_q <= '0;
      known_q <= 1'b0;
      start_block_q <= '0;
      block_q <= '0;
      word_count_q <= '0;
      need_start_q <= 1'b0;
      mix_step_q <= '0;
      resample_step_q <= '0;
      shift_q <= '0;
      points_q <= '0;
      flags_q <= '0;
      status_q <= AcqDone;
    end else begin
      unique case (state_q)
        CaptureIdle: begin
          if (start_i) begin
            // a band reset in the start cycle ends the job as if it had been waiting
            state_q <= band_reset_i[job_i.band] ? CaptureResult : CaptureWait;
            status_q <= AcqBandReset;
            band_q <= BandWidth'(job_i.band);
            mix_step_q <= job_i.mix_step;
            resample_step_q <= job_i.resample_step;
            shift_q <= job_i.requant_shift;
            points_q <= points_i;
            flags_q <= '0;
            flags_q.band <= job_i.band;
            need_start_q <= 1'b0;
            word_count_q <= '0;
            if (job_i.capture == CaptureNamed) begin
              known_q <= 1'b1;
              start_block_q <= job_i.block;
              block_q <= job_i.block;
            end else if (published_valid_i[job_i.band]) begin
              known_q <= 1'b1;
              start_block_q <= published_block_i[job_i.band] + 1'b1;
              block_q <= published_block_i[job_i.band] + 1'b1;
            end else begin
              known_q <= 1'b0;
            end
          end
        end

        CaptureWait: begin
          if (band_reset) begin
            state_q  <= CaptureResult;
            status_q <= AcqBandReset;
          end else if (!known_q) begin
            // the first block to be published
            if (published_valid_i[band_q]) begin
              known_q <= 1'b1;
              start_block_q <= published_block_i[band_q];
              block_q <= published_block_i[band_q];
            end
          end else if (start_stream) begin
            state_q <= CaptureFirst;
          end
        end

        CaptureFirst: begin
          if (band_reset) begin
            state_q  <= CaptureResult;
            status_q <= AcqBandReset;
          end else if (rsp.valid) begin
            flags_q.band_gen <= rsp.flags.band_gen;
            if (rsp.flags.overrun) begin
              state_q <= CaptureResult;
              status_q <= AcqLate;
              flags_q.overrun <= 1'b1;
              flags_q.gap <= rsp.flags.gap;
              flags_q.overflow <= rsp.flags.overflow;
              flags_q.blanked <= rsp.flags.blanked;
            end else begin
              state_q <= CaptureRun;
              word_count_q <= RingWordIndexWidth'(1);
              flags_q.gap <= rsp.flags.gap;
              flags_q.overflow <= rsp.flags.overflow;
              flags_q.blanked <= rsp.flags.blanked;
            end
          end
        end

        CaptureRun: begin
          if (band_reset) begin
            state_q  <= CaptureResult;
            status_q <= AcqBandReset;
          end else begin
            if (take) begin
              word_count_q <= word_count_q + 1'b1;
              flags_q.gap <= flags_q.gap | rsp.flags.gap;
              flags_q.overflow <= flags_q.overflow | rsp.flags.overflow;
              flags_q.overrun <= flags_q.overrun | rsp.flags.overrun;
              flags_q.blanked <= flags_q.blanked | rsp.flags.blanked;
              if (32'(word_count_q) == WordsPerBlock - 1) begin
                block_q <= block_q + 1'b1;
                need_start_q <= 1'b1;
              end
            end
            if (start_stream) begin
              need_start_q <= 1'b0;
            end
            if (last_point) begin
              state_q  <= CaptureResult;
              status_q <= AcqDone;
            end
          end
        end

        CaptureResult: begin
          state_q <= CaptureIdle;
        end

        default: state_q <= CaptureIdle;
      endcase
    end
  end

  // The first word of the start block is taken in the state that checks it, so it also ends block_q's first word.
  always_comb begin
    result_o = '0;
    result_o.status = status_q;
    result_o.index = known_q ? {start_block_q, BlockOffsetWidth'(0)} : '0;
    result_o.flags = flags_q;
    result_o.flags.valid = (status_q == AcqDone) &&
        !(flags_q.gap || flags_q.overflow || flags_q.overrun || flags_q.blanked);
    result_o.points = written_q;
  end

  assign done_o = (state_q == CaptureResult);
  assign waiting_o = (state_q == CaptureWait);
  assign capturing_o = (state_q == CaptureFirst) || (state_q == CaptureRun);
  assign invalidate_o = first_take || (abort && state_q != CaptureWait);

  // RING PORTS
  always_comb begin
    for (int unsigned b = 0; b < Bands; b++) begin
      ring_req_o[b]   = '0;
      hold_valid_o[b] = 1'b0;
      hold_block_o[b] = '0;
      if (BandWidth'(b) == band_q) begin
        ring_req_o[b].start = start_stream;
        ring_req_o[b].addr.block = block_q;
        ring_req_o[b].addr.word = '0;
        ring_req_o[b].pop = load;
        hold_valid_o[b] = capturing_o;
        hold_block_o[b] = block_q;
      end
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PopWithWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> rsp.valid && !start_stream);

  StartWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == CaptureIdle);

  WordInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> rsp.addr.block == block_q && rsp.addr.word == word_count_q);

  FirstWordAddress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_take |-> rsp.addr.block == start_block_q && rsp.addr.word == '0);

  SumNoWrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mixed_valid |-> (sum_re_q[AcqCaptureSumWidth-1] != mixed_re[AcqWipeWidth-1] ||
                       total_re[AcqCaptureSumWidth-1] == sum_re_q[AcqCaptureSumWidth-1]) &&
                      (sum_im_q[AcqCaptureSumWidth-1] != mixed_im[AcqWipeWidth-1] ||
                       total_im[AcqCaptureSumWidth-1] == sum_im_q[AcqCaptureSumWidth-1]));

  PointsBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written_q <= points_q);

  HoldWhileReading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> capturing_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
