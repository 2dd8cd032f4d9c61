// Carrier-to-noise density and phase lock indicator of a completed window, nine stages in the log domain.
module nen_lock_post
  import nen_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  lock_result_t result_i,  // estimates not yet filled in
    input  lock_window_t window_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_cfg_t    cfg_i,     // thresholds only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         valid_o,
    output lock_result_t result_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned ExponentWidth = 6;
  localparam int unsigned FractionWidth = 6;  // table index
  localparam int unsigned LogWidth = LockLogWidth;
  localparam int unsigned SumWidth = LogWidth + 4;  // signed sums of logs
  localparam int unsigned ProductWidth = SumWidth + 15;
  localparam logic [SumWidth-1:0] LogSampleRate = SumWidth'(6532);  // 2^8 log2(48e6)
  localparam logic [14:0] DecibelsPerOctave = 15'd12330;  // 2^12 x 10 log10(2)
  localparam int unsigned DecibelShift = 12;
  localparam logic signed [LockPliWidth-1:0] PliFull = 16'sd32767;

  typedef logic signed [SumWidth-1:0] sum_t;

  // log2(1 + (f + 0.5) / 64) in 2^-8
  function automatic logic [7:0] log_table(logic [FractionWidth-1:0] f);
    logic [7:0] value;
    case (f)
      6'd0: value = 8'd3;
      6'd1: value = 8'd9;
      6'd2: value = 8'd14;
      6'd3: value = 8'd20;
      6'd4: value = 8'd25;
      6'd5: value = 8'd30;
      6'd6: value = 8'd36;
      6'd7: value = 8'd41;
      6'd8: value = 8'd46;
      6'd9: value = 8'd51;
      6'd10: value = 8'd56;
      6'd11: value = 8'd61;
      6'd12: value = 8'd66;
      6'd13: value = 8'd71;
      6'd14: value = 8'd75;
      6'd15: value = 8'd80;
      6'd16: value = 8'd85;
      6'd17: value = 8'd89;
      6'd18: value = 8'd94;
      6'd19: value = 8'd98;
      6'd20: value = 8'd103;
      6'd21: value = 8'd107;
      6'd22: value = 8'd111;
      6'd23: value = 8'd116;
      6'd24: value = 8'd120;
      6'd25: value = 8'd124;
      6'd26: value = 8'd128;
      6'd27: value = 8'd132;
      6'd28: value = 8'd136;
      6'd29: value = 8'd140;
      6'd30: value = 8'd144;
      6'd31: value = 8'd148;
      6'd32: value = 8'd152;
      6'd33: value = 8'd155;
      6'd34: value = 8'd159;
      6'd35: value = 8'd163;
      6'd36: value = 8'd167;
      6'd37: value = 8'd170;
      6'd38: value = 8'd174;
      6'd39: value = 8'd178;
      6'd40: value = 8'd181;
      6'd41: value = 8'd185;
      6'd42: value = 8'd188;
      6'd43: value = 8'd192;
      6'd44: value = 8'd195;
      6'd45: value = 8'd198;
      6'd46: value = 8'd202;
      6'd47: value = 8'd205;
      6'd48: value = 8'd208;
      6'd49: value = 8'd212;
      6'd50: value = 8'd215;
      6'd51: value = 8'd218;
      6'd52: value = 8'd221;
      6'd53: value = 8'd224;
      6'd54: value = 8'd228;
      6'd55: value = 8'd231;
      6'd56: value = 8'd234;
      6'd57: value = 8'd237;
      6'd58: value = 8'd240;
      6'd59: value = 8'd243;
      6'd60: value = 8'd246;
      6'd61: value = 8'd249;
      6'd62: value = 8'd252;
      default: value = 8'd255;
    endcase
    return value;
  endfunction

  // 2^15 x 2^(-r / 64), the first entry held below 2^15
  function automatic logic [14:0] exp_table(logic [FractionWidth-1:0] r);
    logic [14:0] value;
    case (r)
      6'd0: value = 15'd32767;
      6'd1: value = 15'd32415;
      6'd2: value = 15'd32066;
      6'd3: value = 15'd31720;
      6'd4: value = 15'd31379;
      6'd5: value = 15'd31041;
      6'd6: value = 15'd30706;
      6'd7: value = 15'd30376;
      6'd8: value = 15'd30048;
      6'd9: value = 15'd29725;
      6'd10: value = 15'd29405;
      6'd11: value = 15'd29088;
      6'd12: value = 15'd28774;
      6'd13: value = 15'd28464;
      6'd14: value = 15'd28158;
      6'd15: value = 15'd27855;
      6'd16: value = 15'd27554;
      6'd17: value = 15'd27258;
      6'd18: value = 15'd26964;
      6'd19: value = 15'd26674;
      6'd20: value = 15'd26386;
      6'd21: value = 15'd26102;
      6'd22: value = 15'd25821;
      6'd23: value = 15'd25543;
      6'd24: value = 15'd25268;
      6'd25: value = 15'd24995;
      6'd26: value = 15'd24726;
      6'd27: value = 15'd24460;
      6'd28: value = 15'd24196;
      6'd29: value = 15'd23936;
      6'd30: value = 15'd23678;
      6'd31: value = 15'd23423;
      6'd32: value = 15'd23170;
      6'd33: value = 15'd22921;
      6'd34: value = 15'd22674;
      6'd35: value = 15'd22430;
      6'd36: value = 15'd22188;
      6'd37: value = 15'd21949;
      6'd38: value = 15'd21713;
      6'd39: value = 15'd21479;
      6'd40: value = 15'd21247;
      6'd41: value = 15'd21019;
      6'd42: value = 15'd20792;
      6'd43: value = 15'd20568;
      6'd44: value = 15'd20347;
      6'd45: value = 15'd20127;
      6'd46: value = 15'd19911;
      6'd47: value = 15'd19696;
      6'd48: value = 15'd19484;
      6'd49: value = 15'd19274;
      6'd50: value = 15'd19066;
      6'd51: value = 15'd18861;
      6'd52: value = 15'd18658;
      6'd53: value = 15'd18457;
      6'd54: value = 15'd18258;
      6'd55: value = 15'd18061;
      6'd56: value = 15'd17867;
      6'd57: value = 15'd17674;
      6'd58: value = 15'd17484;
      6'd59: value = 15'd17296;
      6'd60: value = 15'd17109;
      6'd61: value = 15'd16925;
      6'd62: value = 15'd16743;
      default: value = 15'd16562;
    endcase
    return value;
  endfunction

  function automatic logic [ExponentWidth-1:0] top_bit(logic [63:0] value);
    logic [ExponentWidth-1:0] position;
    position = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) position = ExponentWidth'(i);
    end
    return position;
  endfunction

  // bits below the leading one, then the table
  function automatic logic [LogWidth-1:0] log_value(logic [63:0] value,
                                                    logic [ExponentWidth-1:0] exponent);
    logic [FractionWidth-1:0] fraction;
    fraction = FractionWidth'((value << (ExponentWidth'(63) - exponent)) >> (63 - FractionWidth));
    return {exponent, log_table(fraction)};
  endfunction

  logic [Stages-1:0] valid_q;
  lock_result_t result_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    result_q[0] <= result_i;
    for (int s = 1; s < Stages; s++) result_q[s] <= result_q[s-1];
  end

  // STAGE 1, CARRIES RESOLVED
  logic [63:0] prompt1_q;
  logic [63:0] noise1_q;
  logic [63:0] narrow1_q;
  logic [31:0] span1_q;
  logic [LockWindowWidth-1:0] window1_q;

  always_ff @(posedge clk_i) begin
    prompt1_q <= {window_i.prompt.high + 32'(window_i.prompt.carry), window_i.prompt.low};
    noise1_q  <= {window_i.noise.high + 32'(window_i.noise.carry), window_i.noise.low};
    narrow1_q <= {window_i.narrow.high + 32'(window_i.narrow.carry), window_i.narrow.low};
    span1_q   <= window_i.span;
    window1_q <= window_i.window;
  end

  // STAGE 2, LOW WORD OF PROMPT MINUS NOISE
  logic [32:0] excess_low;
  logic [31:0] excess2_low_q;
  logic borrow2_q;
  logic [31:0] prompt2_high_q;
  logic [63:0] noise2_q;
  logic [63:0] narrow2_q;  // one's complement magnitude
  logic narrow2_negative_q;
  logic [31:0] span2_q;
  logic [LockWindowWidth-1:0] window2_q;

  assign excess_low = {1'b0, prompt1_q[31:0]} - {1'b0, noise1_q[31:0]};

  always_ff @(posedge clk_i) begin
    excess2_low_q      <= excess_low[31:0];
    borrow2_q          <= excess_low[32];
    prompt2_high_q     <= prompt1_q[63:32];
    noise2_q           <= noise1_q;
    narrow2_q          <= narrow1_q ^ {64{narrow1_q[63]}};
    narrow2_negative_q <= narrow1_q[63];
    span2_q            <= span1_q;
    window2_q          <= window1_q;
  end

  // STAGE 3, HIGH WORD
  logic [63:0] excess3_q;
  logic [63:0] noise3_q;
  logic [63:0] narrow3_q;
  logic narrow3_negative_q;
  logic [31:0] span3_q;
  logic [LockWindowWidth-1:0] window3_q;

  always_ff @(posedge clk_i) begin
    excess3_q          <= {prompt2_high_q - noise2_q[63:32] - 32'(borrow2_q), excess2_low_q};
    noise3_q           <= noise2_q;
    narrow3_q          <= narrow2_q;
    narrow3_negative_q <= narrow2_negative_q;
    span3_q            <= span2_q;
    window3_q          <= window2_q;
  end

  // STAGE 4, LEADING ONES
  logic [63:0] excess4_q;
  logic [63:0] noise4_q;
  logic [63:0] narrow4_q;
  logic [31:0] span4_q;
  logic [ExponentWidth-1:0] excess4_top_q;
  logic [ExponentWidth-1:0] noise4_top_q;
  logic [ExponentWidth-1:0] narrow4_top_q;
  logic [ExponentWidth-1:0] span4_top_q;
  logic estimate4_q;
  logic pli4_q;
  logic narrow4_negative_q;
  logic [LockWindowWidth-1:0] window4_q;

  always_ff @(posedge clk_i) begin
    excess4_q <= excess3_q;
    noise4_q <= noise3_q;
    narrow4_q <= narrow3_q;
    span4_q <= span3_q;
    excess4_top_q <= top_bit(excess3_q);
    noise4_top_q <= top_bit(noise3_q);
    narrow4_top_q <= top_bit(narrow3_q);
    span4_top_q <= top_bit(64'(span3_q));
    estimate4_q <= !excess3_q[63] && (excess3_q != '0) && (noise3_q != '0) && (span3_q != '0);
    pli4_q <= (narrow3_q != '0);
    narrow4_negative_q <= narrow3_negative_q;
    window4_q <= window3_q;
  end

  // STAGE 5, LOGARITHMS
  logic [LogWidth-1:0] excess5_log_q;
  logic [LogWidth-1:0] noise5_log_q;
  logic [LogWidth-1:0] narrow5_log_q;
  logic [LogWidth-1:0] span5_log_q;
  logic estimate5_q;
  logic pli5_q;
  logic narrow5_negative_q;
  logic [LockWindowWidth-1:0] window5_q;

  always_ff @(posedge clk_i) begin
    excess5_log_q      <= log_value(excess4_q, excess4_top_q);
    noise5_log_q       <= log_value(noise4_q, noise4_top_q);
    narrow5_log_q      <= log_value(narrow4_q, narrow4_top_q);
    span5_log_q        <= log_value(64'(span4_q), span4_top_q);
    estimate5_q        <= estimate4_q;
    pli5_q             <= pli4_q;
    narrow5_negative_q <= narrow4_negative_q;
    window5_q          <= window4_q;
  end

  // STAGE 6, DIFFERENCES
  sum_t ratio6_q;  // log2 of excess over noise
  sum_t time6_q;  // log2 of the integration time in seconds, negated
  sum_t coherence6_q;  // log2 of the narrow-band ratio
  logic estimate6_q;
  logic pli6_q;
  logic narrow6_negative_q;

  always_ff @(posedge clk_i) begin
    ratio6_q <= sum_t'(excess5_log_q) - sum_t'(noise5_log_q);
    time6_q <= sum_t'(span5_log_q) - sum_t'({window5_q, 8'h00}) - LogSampleRate;
    coherence6_q <= sum_t'(narrow5_log_q) - sum_t'(excess5_log_q);
    estimate6_q <= estimate5_q;
    pli6_q <= pli5_q;
    narrow6_negative_q <= narrow5_negative_q;
  end

  // STAGE 7, DENSITY AND INDICATOR MAGNITUDE
  sum_t density7_q;
  logic [14:0] pli7_q;
  logic estimate7_q;
  logic narrow7_negative_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the two lowest bits are below the table step
  sum_t coherence_negated;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [14:0] pli_magnitude;

  assign coherence_negated = -coherence6_q;

  always_comb begin
    if (!estimate6_q || !pli6_q) begin
      pli_magnitude = '0;
    end else if (!coherence6_q[SumWidth-1]) begin
      pli_magnitude = PliFull[14:0];
    end else if (coherence_negated[SumWidth-1:8] > (SumWidth - 8)'(15)) begin
      pli_magnitude = '0;
    end else begin
      pli_magnitude = exp_table(coherence_negated[7:2]) >> coherence_negated[11:8];
    end
  end

  always_ff @(posedge clk_i) begin
    density7_q <= ratio6_q - time6_q;
    pli7_q <= pli_magnitude;
    estimate7_q <= estimate6_q;
    narrow7_negative_q <= narrow6_negative_q;
  end

  // STAGE 8, DECIBELS
  logic signed [ProductWidth-1:0] decibels8_q;
  logic signed [LockPliWidth-1:0] pli8_q;
  logic estimate8_q;

  always_ff @(posedge clk_i) begin
    decibels8_q <= ProductWidth'(density7_q) * $signed({1'b0, DecibelsPerOctave});
    pli8_q <= narrow7_negative_q ? -$signed({1'b0, pli7_q}) : $signed({1'b0, pli7_q});
    estimate8_q <= estimate7_q;
  end

  // STAGE 9, LIMITS
  logic signed [ProductWidth-1:0] decibels;
  logic [LockCn0Width-1:0] cn0_9_q;
  logic signed [LockPliWidth-1:0] pli9_q;

  assign decibels = decibels8_q >>> DecibelShift;

  always_ff @(posedge clk_i) begin
    if (!estimate8_q || decibels < 0) begin
      cn0_9_q <= '0;
    end else if (decibels > ProductWidth'(2 ** LockCn0Width - 1)) begin
      cn0_9_q <= '1;
    end else begin
      cn0_9_q <= decibels[LockCn0Width-1:0];
    end
    pli9_q <= pli8_q;
  end

  // LOCK DECISION
  always_comb begin
    result_o = result_q[Stages-1];
    if (result_q[Stages-1].window_end) begin
      result_o.cn0  = cn0_9_q;
      result_o.pli  = pli9_q;
      result_o.lock = (cn0_9_q >= cfg_i.cn0_threshold) && (pli9_q >= cfg_i.pli_threshold);
    end
  end

  assign valid_o = valid_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ValidKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  WindowSumsFit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] && result_q[0].window_end |-> !prompt1_q[63] && !noise1_q[63]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
