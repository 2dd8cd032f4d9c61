// Carrier wipe-off, six code taps and the twelve accumulators of a lane.
module nen_corr_taps
  import nen_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 advance_i,
    input  logic                                 load_i,        // a new pass starts
    input  acc_set_t                             acc_i,         // accumulators at the pass start
    input  tap_offset_t    [           Taps-1:0] tap_offset_i,  // constant during a pass
    input  logic           [SubcarrierSlots-1:0] subcarrier_i,
    input  logic           [    WindowChips-1:0] window_i,
    input  logic                                 slot_valid_i,
    input  lane_tap_slot_t                       slot_i,
    output logic                                 dump_push_o,
    output dump_t                                dump_o,
    output acc_set_t                             acc_o,
    output logic                                 busy_o         // samples still in the stages
);

  localparam int unsigned WipeWidth = 8;  // |wi|, |wq| <= 80
  localparam int unsigned PairWidth = WipeWidth + 1;
  localparam int unsigned PositionWidth = 11;  // F[47:42] + offset, -256 to 319
  localparam int unsigned Samples = 2;

  typedef logic signed [WipeWidth-1:0] wipe_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [3:0] trig_t;

  // CARRIER TABLE
  // COS[k] = round(7 cos(2 pi (k + 0.5) / 64)) for one quadrant; the others follow by symmetry.
  function automatic trig_t quadrant_cos(logic [3:0] k);
    case (k)
      4'd0, 4'd1, 4'd2, 4'd3: return 4'sd7;
      4'd4, 4'd5, 4'd6: return 4'sd6;
      4'd7, 4'd8: return 4'sd5;
      4'd9, 4'd10: return 4'sd4;
      4'd11: return 4'sd3;
      4'd12, 4'd13: return 4'sd2;
      4'd14: return 4'sd1;
      default: return 4'sd0;
    endcase
  endfunction

  function automatic trig_t table_cos(logic [5:0] k);
    case (k[5:4])
      2'd0: return quadrant_cos(k[3:0]);
      2'd1: return -quadrant_cos(~k[3:0]);
      2'd2: return -quadrant_cos(k[3:0]);
      default: return quadrant_cos(~k[3:0]);
    endcase
  endfunction

  function automatic trig_t table_sin(logic [5:0] k);
    case (k[5:4])
      2'd0: return quadrant_cos(~k[3:0]);
      2'd1: return quadrant_cos(k[3:0]);
      2'd2: return -quadrant_cos(~k[3:0]);
      default: return -quadrant_cos(k[3:0]);
    endcase
  endfunction

  // STAGE 1: WIPE-OFF AND TAP POSITIONS
  logic                                                                  s1_valid_q;
  logic    [Samples-1:0]                                                 s1_take_q;
  wipe_t   [Samples-1:0]                                                 s1_wi_q;
  wipe_t   [Samples-1:0]                                                 s1_wq_q;
  logic    [Samples-1:0][              Taps-1:0][WindowPointerWidth-1:0] s1_index_q;
  logic    [Samples-1:0][              Taps-1:0][                   3:0] s1_slot_q;
  logic                                                                  s1_dump_a_q;
  logic                                                                  s1_dump_b_q;
  dump_t                                                                 s1_dump_q;

  sample_t [Samples-1:0]                                                 in_sample;
  logic    [Samples-1:0][                   5:0]                         in_phase;
  logic    [Samples-1:0][                   5:0]                         in_frac;
  logic    [Samples-1:0][WindowPointerWidth-1:0]                         in_pointer;

  assign in_sample = {slot_i.sample_b, slot_i.sample_a};
  assign in_phase = {slot_i.phase_b, slot_i.phase_a};
  assign in_frac = {slot_i.frac_b, slot_i.frac_a};
  assign in_pointer = {slot_i.pointer_b, slot_i.pointer_a};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance_i) begin
      s1_valid_q <= slot_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && slot_valid_i) begin
      s1_take_q <= {slot_i.valid_b, slot_i.valid_a};
      for (int s = 0; s < Samples; s++) begin
        trig_t cosine;
        trig_t sine;
        cosine = table_cos(in_phase[s]);
        sine   = table_sin(in_phase[s]);
        s1_wi_q[s] <= WipeWidth'(in_sample[s].i * cosine) + WipeWidth'(in_sample[s].q * sine);
        s1_wq_q[s] <= WipeWidth'(in_sample[s].q * cosine) - WipeWidth'(in_sample[s].i * sine);
        for (int t = 0; t < Taps; t++) begin
          logic signed [PositionWidth-1:0] position;
          /* verilator lint_off UNUSEDSIGNAL */  // -4 to +4 fits the pointer width
          logic signed [PositionWidth-1:0] chip_offset;
          /* verilator lint_on UNUSEDSIGNAL */
          position = PositionWidth'({1'b0, in_frac[s]}) + PositionWidth'(tap_offset_i[t]);
          chip_offset = position >>> 6;
          s1_index_q[s][t] <= in_pointer[s] + WindowPointerWidth'(chip_offset);
          s1_slot_q[s][t]  <= position[5:2];
        end
      end
      s1_dump_a_q <= slot_i.dump_a;
      s1_dump_b_q <= slot_i.dump_b;
      s1_dump_q   <= slot_i.dump;
    end
  end

  // STAGE 2: REPLICA
  logic                          s2_valid_q;
  logic  [Samples-1:0]           s2_take_q;
  wipe_t [Samples-1:0]           s2_wi_q;
  wipe_t [Samples-1:0]           s2_wq_q;
  logic  [Samples-1:0][Taps-1:0] s2_invert_q;
  logic                          s2_dump_a_q;
  logic                          s2_dump_b_q;
  dump_t                         s2_dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance_i) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && s1_valid_q) begin
      s2_take_q <= s1_take_q;
      s2_wi_q   <= s1_wi_q;
      s2_wq_q   <= s1_wq_q;
      for (int s = 0; s < Samples; s++) begin
        for (int t = 0; t < Taps; t++) begin
          s2_invert_q[s][t] <= window_i[s1_index_q[s][t]] ^ subcarrier_i[s1_slot_q[s][t]];
        end
      end
      s2_dump_a_q <= s1_dump_a_q;
      s2_dump_b_q <= s1_dump_b_q;
      s2_dump_q   <= s1_dump_q;
    end
  end

  // STAGE 3: PRODUCTS AND PAIR SUMS
  logic                  s3_valid_q;
  pair_t [Taps-1:0][1:0] s3_first_q;  // sample a, I then Q
  pair_t [Taps-1:0][1:0] s3_second_q;
  pair_t [Taps-1:0][1:0] s3_both_q;
  logic                  s3_dump_a_q;
  logic                  s3_dump_b_q;
  dump_t                 s3_dump_q;

  function automatic pair_t product(wipe_t value, logic invert, logic take);
    pair_t widened;
    widened = PairWidth'(value);
    if (!take) begin
      return '0;
    end
    return invert ? -widened : widened;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance_i) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && s2_valid_q) begin
      for (int t = 0; t < Taps; t++) begin
        pair_t first_i;
        pair_t first_q;
        pair_t second_i;
        pair_t second_q;
        first_i  = product(s2_wi_q[0], s2_invert_q[0][t], s2_take_q[0]);
        first_q  = product(s2_wq_q[0], s2_invert_q[0][t], s2_take_q[0]);
        second_i = product(s2_wi_q[1], s2_invert_q[1][t], s2_take_q[1]);
        second_q = product(s2_wq_q[1], s2_invert_q[1][t], s2_take_q[1]);
        s3_first_q[t]  <= {first_q, first_i};
        s3_second_q[t] <= {second_q, second_i};
        s3_both_q[t]   <= {first_q + second_q, first_i + second_i};
      end
      s3_dump_a_q <= s2_dump_a_q;
      s3_dump_b_q <= s2_dump_b_q;
      s3_dump_q   <= s2_dump_q;
    end
  end

  // STAGE 4: ACCUMULATORS
  // A dump at a closes before both samples, a dump at b after sample a only.
  acc_set_t acc_q;
  acc_set_t dump_acc_q;
  logic     dump_push_q;
  dump_t    dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      dump_push_q <= 1'b0;
    end else if (advance_i) begin
      dump_push_q <= s3_valid_q && (s3_dump_a_q || s3_dump_b_q);
      if (load_i) begin
        acc_q <= acc_i;
      end else if (s3_valid_q) begin
        for (int t = 0; t < Taps; t++) begin
          if (s3_dump_a_q) begin
            acc_q[t].i <= AccWidth'(s3_both_q[t][0]);
            acc_q[t].q <= AccWidth'(s3_both_q[t][1]);
          end else if (s3_dump_b_q) begin
            acc_q[t].i <= AccWidth'(s3_second_q[t][0]);
            acc_q[t].q <= AccWidth'(s3_second_q[t][1]);
          end else begin
            acc_q[t].i <= acc_q[t].i + AccWidth'(s3_both_q[t][0]);
            acc_q[t].q <= acc_q[t].q + AccWidth'(s3_both_q[t][1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && s3_valid_q && (s3_dump_a_q || s3_dump_b_q)) begin
      dump_q <= s3_dump_q;
      for (int t = 0; t < Taps; t++) begin
        if (s3_dump_a_q) begin
          dump_acc_q[t] <= acc_q[t];
        end else begin
          dump_acc_q[t].i <= acc_q[t].i + AccWidth'(s3_first_q[t][0]);
          dump_acc_q[t].q <= acc_q[t].q + AccWidth'(s3_first_q[t][1]);
        end
      end
    end
  end

  always_comb begin
    dump_o = dump_q;
    dump_o.acc = dump_acc_q;
  end

  assign dump_push_o = dump_push_q && advance_i;
  assign acc_o = acc_q;
  assign busy_o = slot_valid_i || s1_valid_q || s2_valid_q || s3_valid_q || dump_push_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar t = 0; t < Taps; t++) begin : g_check
    // A pair adds at most 160, so a sign change against the addend's sign is a wrap.
    AccumulatorNoWrapI :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance_i && s3_valid_q && !load_i && !s3_dump_a_q && !s3_dump_b_q &&
        (acc_q[t].i[AccWidth-1] == s3_both_q[t][0][PairWidth-1])
        |=> acc_q[t].i[AccWidth-1] == $past(
        acc_q[t].i[AccWidth-1]
    ));

    AccumulatorNoWrapQ :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance_i && s3_valid_q && !load_i && !s3_dump_a_q && !s3_dump_b_q &&
        (acc_q[t].q[AccWidth-1] == s3_both_q[t][1][PairWidth-1])
        |=> acc_q[t].q[AccWidth-1] == $past(
        acc_q[t].q[AccWidth-1]
    ));

    PairInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s3_valid_q |-> s3_both_q[t][0] <= 160 && s3_both_q[t][0] >= -160);

    TapInWindow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_valid_q && s1_take_q[0] |-> 32'(s1_index_q[0][t]) < WindowTarget);
  end

  LoadIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> !(s1_valid_q || s2_valid_q || s3_valid_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
