// Correlator datapath of one lane: ring feed, NCO sequencer and the pass pipeline.
module nen_corr
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANE = 0,
    parameter type ring_req_t = ring_rd_req_t,
    parameter type ring_rsp_t = ring_rd_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         hold_i,         // an output FIFO is full
    input  logic         pass_valid_i,
    output logic         pass_ready_o,
    input  lane_pass_t   pass_i,
    output logic         final_valid_o,
    input  logic         final_ready_i,
    output lane_final_t  final_o,
    output ring_req_t    ring_req_o,
    input  ring_rsp_t    ring_rsp_i,
    output logic         dump_push_o,
    output dump_t        dump_o,
    output logic         latch_push_o,
    output epoch_latch_t latch_o,
    output logic         stop_valid_o,   // the running pass closed an integration and waits
    output context_t     stop_ctx_o
);

  localparam int unsigned StepSumWidth = CodeFracWidth + 2;
  localparam int unsigned AdjustSumWidth = CodeAdjWidth + 1;
  localparam int unsigned CarrSumWidth = CarrPhaseWidth + 2;
  localparam int unsigned CursorWidth = BlockOffsetWidth + 1;
  localparam int unsigned WordSampleWidth = 5;
  localparam logic [StepSumWidth-1:0] StepLimit = StepSumWidth'((64'd1 << 46) - 1);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqSteps,     // step sums
    SeqClamp,     // clamp and double
    SeqRun,
    SeqCmdWait,   // earlier samples leave the tracker
    SeqCmdAdd,    // adjusted phases
    SeqCmdApply,
    SeqDrain
  } seq_e;

  logic advance;
  assign advance = !hold_i;

  // PASS BANK
  /* verilator lint_off UNUSEDSIGNAL */  // the tracker keeps its own copy of the dump state
  lane_pass_t bank_q;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_e seq_q;
  logic load;

  assign pass_ready_o = advance && (seq_q == SeqIdle);
  assign load = pass_valid_i && pass_ready_o;

  always_ff @(posedge clk_i) begin
    if (load) begin
      bank_q <= pass_i;
    end
  end

  // SEQUENCER STATE
  logic           [       CursorWidth-1:0] offset_q;
  logic           [    CarrPhaseWidth-1:0] phase_q;
  logic           [     CodeFracWidth-1:0] frac_q;
  logic signed    [    CarrPhaseWidth-1:0] carr_base_q;
  logic signed    [    CarrPhaseWidth-1:0] carr_corr_q;
  logic           [     CodeFracWidth-1:0] code_base_q;
  logic signed    [     CodeFracWidth-1:0] code_corr_q;
  chan_mode_e                              mode_q;
  logic signed    [    CarrPhaseWidth-1:0] carr_step_q;
  logic signed    [      StepSumWidth-1:0] code_sum_q;
  logic           [     CodeFracWidth-1:0] code_step_q;
  logic signed    [      CarrPhaseWidth:0] carr_double_q;
  logic           [       CodeFracWidth:0] code_double_q;
  logic           [                   1:0] cmd_pending_q;
  logic           [                   1:0] cmd_applied_q;
  logic           [                   1:0] cmd_rejected_q;
  logic                                    cmd_select_q;  // command being applied
  logic                                    first_q;  // no slot of the pass sent yet
  /* verilator lint_off UNUSEDSIGNAL */  // the top bit only repeats the sign of a -2 to +2 move
  logic signed    [    AdjustSumWidth-1:0] frac_adjusted_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed    [      CarrSumWidth-1:0] phase_adjusted_q;
  logic                                    ring_start_q;

  // SLOT TO THE TRACKER
  logic                                    slot_valid_q;
  lane_slot_t                              slot_q;

  // TRACKER AND TAPS
  logic                                    tap_valid;
  lane_tap_slot_t                          tap_slot;
  logic                                    track_stopped;
  logic                                    track_busy;
  logic                                    taps_busy;
  logic           [WindowPointerWidth-1:0] track_pointer;
  lane_final_t                             track_final;
  acc_set_t                                taps_acc;

  // EVENTS AT THE CURRENT SAMPLE
  logic           [                   1:0] cmd_here;
  logic           [                   1:0] cmd_next;
  logic                                    word_ready;
  logic                                    pair;
  logic                                    emit;
  logic           [       CursorWidth-1:0] offset_after;
  logic           [   WordSampleWidth-1:0] sample_a_index;
  logic           [   WordSampleWidth-1:0] sample_b_index;
  logic                                    drained;

  for (genvar c = 0; c < 2; c++) begin : g_cmd
    assign cmd_here[c] = cmd_pending_q[c] &&
        (bank_q.cmd[c].index[BlockOffsetWidth-1:0] == offset_q[BlockOffsetWidth-1:0]);
    assign cmd_next[c] = cmd_pending_q[c] &&
        (bank_q.cmd[c].index[BlockOffsetWidth-1:0] == offset_q[BlockOffsetWidth-1:0] + 1'b1);
  end

  assign word_ready = ring_rsp_i.valid && !ring_start_q && (ring_rsp_i.addr.block == bank_q.block) &&
      (ring_rsp_i.addr.word == offset_q[BlockOffsetWidth-1:WordSampleWidth]);
  assign pair = !offset_q[0] && (cmd_next == '0);
  assign emit = advance && (seq_q == SeqRun) && !track_stopped && (cmd_here == '0) && word_ready;
  assign offset_after = offset_q + CursorWidth'(pair ? 2 : 1);
  assign sample_a_index = offset_q[WordSampleWidth-1:0];
  assign sample_b_index = sample_a_index + 1'b1;
  assign drained = !slot_valid_q && !track_busy && !tap_valid && !taps_busy;

  // NCO ARITHMETIC
  logic        [      CarrSumWidth-1:0] phase_single;
  logic        [      CarrSumWidth-1:0] phase_double;
  logic        [       CodeFracWidth:0] frac_single;
  logic        [     CodeFracWidth+1:0] frac_double;
  logic signed [                   1:0] wrap_single;
  logic signed [                   1:0] wrap_double;
  logic signed [      StepSumWidth-1:0] code_sum;
  logic        [     CodeFracWidth-1:0] code_clamped;
  /* verilator lint_off UNUSEDSIGNAL */  // tag, index and channel matter only for the status
  nco_cmd_t                             cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [                   2:0] chip_move;
  logic signed [WindowPointerWidth+1:0] pointer_moved;
  logic                                 reject;
  chan_mode_e                           mode_next;

  assign phase_single = {2'b00, phase_q} + {{2{carr_step_q[CarrPhaseWidth-1]}}, carr_step_q};
  assign phase_double = {2'b00, phase_q} + {carr_double_q[CarrPhaseWidth], carr_double_q};
  assign frac_single = {1'b0, frac_q} + {1'b0, code_step_q};
  assign frac_double = {2'b00, frac_q} + {1'b0, code_double_q};
  assign wrap_single = phase_single[CarrSumWidth-1-:2];
  assign wrap_double = phase_double[CarrSumWidth-1-:2];

  assign code_sum = StepSumWidth'(code_base_q) + StepSumWidth'(code_corr_q);
  assign code_clamped = code_sum_q[StepSumWidth-1] ? '0 :
      (code_sum_q > StepLimit) ? CodeFracWidth'(StepLimit) : CodeFracWidth'(code_sum_q);

  assign cmd = bank_q.cmd[cmd_select_q];
  assign chip_move = frac_adjusted_q[CodeFracWidth+2:CodeFracWidth];
  assign pointer_moved = (WindowPointerWidth + 2)'(track_pointer) + (WindowPointerWidth + 2)'(chip_move);
  assign reject = pointer_moved < $signed((WindowPointerWidth + 2)'(WindowLowest));
  assign mode_next = cmd.set_mode ? cmd.mode : mode_q;

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      offset_q <= '0;
      phase_q <= '0;
      frac_q <= '0;
      carr_base_q <= '0;
      carr_corr_q <= '0;
      code_base_q <= '0;
      code_corr_q <= '0;
      mode_q <= ModeScalar;
      carr_step_q <= '0;
      code_sum_q <= '0;
      code_step_q <= '0;
      carr_double_q <= '0;
      code_double_q <= '0;
      cmd_pending_q <= '0;
      cmd_applied_q <= '0;
      cmd_rejected_q <= '0;
      cmd_select_q <= 1'b0;
      first_q <= 1'b0;
      frac_adjusted_q <= '0;
      phase_adjusted_q <= '0;
      ring_start_q <= 1'b0;
    end else if (advance || (seq_q == SeqDrain)) begin
      // With the pipeline drained a hold has nothing left to stop, so the final handshake goes on.
      ring_start_q <= load;
      unique case (seq_q)
        SeqIdle: begin
          if (load) begin
            seq_q <= SeqSteps;
            offset_q <= {1'b0, pass_i.offset};
            phase_q <= pass_i.state.carr_phase;
            frac_q <= pass_i.state.code_frac;
            carr_base_q <= pass_i.state.carr_base;
            carr_corr_q <= pass_i.state.carr_corr;
            code_base_q <= pass_i.state.code_base;
            code_corr_q <= pass_i.state.code_corr;
            mode_q <= pass_i.state.mode;
            cmd_pending_q <= pass_i.cmd_valid;
            cmd_applied_q <= '0;
            cmd_rejected_q <= '0;
            first_q <= 1'b1;
          end
        end
        SeqSteps: begin
          carr_step_q <= carr_base_q + carr_corr_q;
          code_sum_q <= code_sum;
          seq_q <= SeqClamp;
        end
        SeqClamp: begin
          code_step_q <= code_clamped;
          carr_double_q <= {carr_step_q, 1'b0};
          code_double_q <= {code_clamped, 1'b0};
          seq_q <= SeqRun;
        end
        SeqRun: begin
          if (track_stopped) begin
            seq_q <= SeqDrain;
          end else if (cmd_here != '0) begin
            cmd_select_q <= !cmd_here[0];
            seq_q <= SeqCmdWait;
          end else if (emit) begin
            first_q  <= 1'b0;
            offset_q <= offset_after;
            phase_q  <= pair ? phase_double[CarrPhaseWidth-1:0] : phase_single[CarrPhaseWidth-1:0];
            frac_q   <= pair ? frac_double[CodeFracWidth-1:0] : frac_single[CodeFracWidth-1:0];
            if (offset_after[BlockOffsetWidth]) begin
              seq_q <= SeqDrain;
            end
          end
        end
        SeqCmdWait: begin
          if (track_stopped) begin
            seq_q <= SeqDrain;
          end else if (!slot_valid_q && !track_busy) begin
            seq_q <= SeqCmdAdd;
          end
        end
        SeqCmdAdd: begin
          frac_adjusted_q <= AdjustSumWidth'({1'b0, frac_q}) + AdjustSumWidth'(cmd.code_adjust);
          phase_adjusted_q <= {2'b00, phase_q} + CarrSumWidth'(cmd.carr_adjust);
          seq_q <= SeqCmdApply;
        end
        SeqCmdApply: begin
          cmd_pending_q[cmd_select_q] <= 1'b0;
          if (reject) begin
            cmd_rejected_q[cmd_select_q] <= 1'b1;
          end else begin
            cmd_applied_q[cmd_select_q] <= 1'b1;
            frac_q <= frac_adjusted_q[CodeFracWidth-1:0];
            phase_q <= phase_adjusted_q[CarrPhaseWidth-1:0];
            mode_q <= mode_next;
            if (cmd.set_carr_step) begin
              carr_base_q <= cmd.carr_step;
            end
            if (cmd.set_code_step) begin
              code_base_q <= cmd.code_step;
            end
            if (!(mode_next inside {ModeScalar, ModeHybrid})) begin
              carr_corr_q <= '0;
            end
            if (mode_next != ModeScalar) begin
              code_corr_q <= '0;
            end
          end
          seq_q <= SeqSteps;
        end
        default: begin
          if (drained && final_ready_i) begin
            seq_q <= SeqIdle;
          end
        end
      endcase
    end
  end

  // SLOT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (advance) begin
      slot_valid_q <= emit || (seq_q == SeqCmdApply && !reject);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && emit) begin
      slot_q.move <= 1'b0;
      slot_q.offset <= offset_q[BlockOffsetWidth-1:0];
      slot_q.two <= pair;
      slot_q.resume_first <= first_q && bank_q.resume;
      slot_q.phase_a <= phase_q;
      slot_q.phase_b <= phase_single[CarrPhaseWidth-1:0];
      slot_q.wrap_ab <= wrap_single;
      slot_q.wrap_total <= pair ? wrap_double : wrap_single;
      slot_q.frac_a <= frac_q;
      slot_q.frac_b <= frac_single[CodeFracWidth-1:0];
      slot_q.carry_ab <= frac_single[CodeFracWidth];
      slot_q.carry_total <= pair ? frac_double[CodeFracWidth] : frac_single[CodeFracWidth];
      slot_q.next_phase <= pair ? phase_double[CarrPhaseWidth-1:0] :
          phase_single[CarrPhaseWidth-1:0];
      slot_q.next_frac <= pair ? frac_double[CodeFracWidth-1:0] : frac_single[CodeFracWidth-1:0];
      slot_q.sample_a <= ring_rsp_i.data[8*sample_a_index+:8];
      slot_q.sample_b <= ring_rsp_i.data[8*sample_b_index+:8];
      slot_q.flags <= ring_rsp_i.flags;
      slot_q.epoch_a <= bank_q.epoch_valid &&
          (bank_q.epoch_offset == offset_q[BlockOffsetWidth-1:0]);
      slot_q.epoch_b <= bank_q.epoch_valid && pair &&
          (bank_q.epoch_offset == offset_q[BlockOffsetWidth-1:0] + 1'b1);
      slot_q.chip_move <= '0;
      slot_q.whole_move <= '0;
      slot_q.mode <= mode_q;
    end else if (advance && seq_q == SeqCmdApply) begin
      slot_q <= '0;
      slot_q.move <= 1'b1;
      slot_q.chip_move <= chip_move;
      slot_q.whole_move <= phase_adjusted_q[CarrSumWidth-1-:2];
      slot_q.next_phase <= phase_adjusted_q[CarrPhaseWidth-1:0];
      slot_q.next_frac <= frac_adjusted_q[CodeFracWidth-1:0];
      slot_q.mode <= mode_next;
    end
  end

  // RING PORT
  always_comb begin
    ring_req_o = '0;
    ring_req_o.start = ring_start_q;
    ring_req_o.addr.block = bank_q.block;
    ring_req_o.addr.word = bank_q.offset[BlockOffsetWidth-1:WordSampleWidth];
    ring_req_o.pop = emit && (offset_after[WordSampleWidth-1:0] == '0);
  end

  // TRACKER
  nen_corr_track #(
      .CFG (CFG),
      .LANE(LANE)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance),
      .load_i      (load),
      .pass_i      (pass_i),
      .slot_valid_i(slot_valid_q),
      .slot_i      (slot_q),
      .tap_valid_o (tap_valid),
      .tap_o       (tap_slot),
      .latch_push_o(latch_push_o),
      .latch_o     (latch_o),
      .stopped_o   (track_stopped),
      .busy_o      (track_busy),
      .pointer_o   (track_pointer),
      .final_o     (track_final)
  );

  // TAPS
  nen_corr_taps u_taps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance),
      .load_i      (load),
      .acc_i       (pass_i.state.acc),
      .tap_offset_i(bank_q.tap_offset),
      .subcarrier_i(bank_q.code.subcarrier),
      .window_i    (bank_q.state.window),
      .slot_valid_i(tap_valid),
      .slot_i      (tap_slot),
      .dump_push_o (dump_push_o),
      .dump_o      (dump_o),
      .acc_o       (taps_acc),
      .busy_o      (taps_busy)
  );

  // WAIT FOR THE UPDATE
  // The context waits from the cycle its pass stops, before its dump can reach the loop engine.
  logic track_stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_stopped_q <= 1'b0;
    end else begin
      track_stopped_q <= track_stopped;
    end
  end

  assign stop_valid_o = track_stopped && !track_stopped_q;
  assign stop_ctx_o = bank_q.ctx;

  // FINAL STATE
  assign final_valid_o = (seq_q == SeqDrain) && drained;

  always_comb begin
    final_o = track_final;
    final_o.cmd_applied = cmd_applied_q;
    final_o.cmd_rejected = cmd_rejected_q;
    final_o.code = bank_q.code;
    final_o.state.carr_base = carr_base_q;
    final_o.state.carr_corr = carr_corr_q;
    final_o.state.code_base = code_base_q;
    final_o.state.code_corr = code_corr_q;
    final_o.state.count = bank_q.state.count;
    final_o.state.window = bank_q.state.window;
    final_o.state.code_state = bank_q.state.code_state;
    final_o.state.acc = taps_acc;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PassHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i && !pass_ready_o |=> pass_valid_i && $stable(
      pass_i
  ));

  FinalHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_o && !final_ready_i |=> final_valid_o && $stable(
      final_o
  ));

  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_req_o.pop |-> ring_rsp_i.valid && !ring_req_o.start);

  ModeAgrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_o |-> final_o.state.mode == mode_q);

  NoCommandAtResume :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q == SeqRun && first_q && bank_q.resume |-> cmd_here == '0);

  StepInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q == SeqRun |-> code_step_q < (CodeFracWidth'(1) << 46));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
