// Power terms of the prompt and noise taps of one dump, six stages and one dump per cycle.
module nen_lock_front
  import nen_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input dump_t dump_i,  // prompt and noise taps only
    /* verilator lint_on UNUSEDSIGNAL */
    input lock_chan_cfg_t chan_cfg_i,
    input logic [LockSlipShiftWidth-1:0] slip_shift_i,
    output logic read_valid_o,  // one cycle ahead of term_valid_o
    output channel_t read_channel_o,
    output logic term_valid_o,
    output lock_term_t term_o
);

  localparam int unsigned ValueWidth = 16;
  localparam int unsigned SquareWidth = 2 * ValueWidth;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned TermShiftWidth = 7;  // signed, -14 to +30
  localparam int unsigned DominantWidth = AccWidth + 4;
  localparam int unsigned Stages = 6;

  typedef logic signed [AccWidth-1:0] wide_t;
  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic signed [SquareWidth-1:0] square_t;

  logic [Stages-1:0] valid_q;

  // bit length of a one's complement magnitude
  function automatic logic [ShiftWidth-1:0] bit_length(logic [AccWidth-2:0] value);
    logic [ShiftWidth-1:0] length;
    length = '0;
    for (int i = 0; i < AccWidth - 1; i++) begin
      if (value[i]) length = ShiftWidth'(i + 1);
    end
    return length;
  endfunction

  function automatic logic [AccWidth-2:0] magnitude(wide_t value);
    return value[AccWidth-2:0] ^ {(AccWidth - 1) {value[AccWidth-1]}};
  endfunction

  function automatic logic [63:0] place(logic [63:0] value,
                                        logic signed [TermShiftWidth-1:0] shift);
    logic [63:0] result;
    if (shift >= 0) begin
      result = value << shift;
    end else begin
      result = $unsigned($signed(value) >>> (-shift));
    end
    return result;
  endfunction

  // STAGE 1, DUMP TAKEN
  typedef struct packed {
    channel_t                  channel;
    channel_gen_t              generation;
    sample_index_t             index;
    logic [CodeEpochWidth-1:0] code_epoch;
    dump_flags_t               flags;
    lock_chan_cfg_t            cfg;
  } meta_t;

  meta_t meta_q[Stages];
  wide_t raw_q[4];  // prompt I, prompt Q, noise I, noise Q
  logic [LockSlipShiftWidth-1:0] slip_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0].channel    <= dump_i.channel;
    meta_q[0].generation <= dump_i.generation;
    meta_q[0].index      <= dump_i.index;
    meta_q[0].code_epoch <= dump_i.code_epoch;
    meta_q[0].flags      <= dump_i.flags;
    meta_q[0].cfg        <= chan_cfg_i;
    raw_q[0]             <= dump_i.acc[TapPrompt].i;
    raw_q[1]             <= dump_i.acc[TapPrompt].q;
    raw_q[2]             <= dump_i.acc[TapNoise].i;
    raw_q[3]             <= dump_i.acc[TapNoise].q;
    slip_shift_q         <= slip_shift_i;
    for (int s = 1; s < Stages; s++) meta_q[s] <= meta_q[s-1];
  end

  // STAGE 2, COMMON SHIFT AND SIGN TESTS
  logic [AccWidth-2:0] magnitudes[4];
  logic [AccWidth-2:0] combined;
  logic [ShiftWidth-1:0] length;
  logic [DominantWidth-1:0] quadrature_scaled;
  wide_t raw2_q[4];
  logic [ShiftWidth-1:0] shift2_q;
  logic negative2_q;
  logic dominant2_q;

  for (genvar j = 0; j < 4; j++) begin : g_magnitude
    assign magnitudes[j] = magnitude(raw_q[j]);
  end

  assign combined = magnitudes[0] | magnitudes[1] | magnitudes[2] | magnitudes[3];
  assign length = bit_length(combined);
  assign quadrature_scaled = DominantWidth'(magnitudes[1]) << slip_shift_q;

  always_ff @(posedge clk_i) begin
    raw2_q <= raw_q;
    shift2_q <= (length > ShiftWidth'(ValueWidth - 1)) ? length - ShiftWidth'(ValueWidth - 1) : '0;
    negative2_q <= raw_q[0][AccWidth-1];
    dominant2_q <= DominantWidth'(magnitudes[0]) >= quadrature_scaled;
  end

  // STAGE 3, NORMALIZED VALUES
  value_t value3_q[4];
  logic [ShiftWidth-1:0] shift3_q;
  logic negative3_q;
  logic dominant3_q;
  logic signed [25:0] bit_term3_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 4; j++) begin
      value3_q[j] <= ValueWidth'(raw2_q[j] >>> shift2_q);
    end
    shift3_q    <= shift2_q;
    negative3_q <= negative2_q;
    dominant3_q   <= dominant2_q;
    bit_term3_q <= 26'(raw2_q[0] >>> 6);
  end

  // STAGE 4, SQUARES
  square_t square4_q[4];
  logic [ShiftWidth-1:0] shift4_q;
  logic negative4_q;
  logic dominant4_q;
  logic signed [25:0] bit_term4_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 4; j++) square4_q[j] <= value3_q[j] * value3_q[j];
    shift4_q    <= shift3_q;
    negative4_q <= negative3_q;
    dominant4_q   <= dominant3_q;
    bit_term4_q <= bit_term3_q;
  end

  // STAGE 5, POWERS AND THEIR PLACE
  logic [SquareWidth-1:0] prompt5_q;
  logic [SquareWidth-1:0] noise5_q;
  logic signed [SquareWidth-1:0] narrow5_q;
  logic signed [TermShiftWidth-1:0] place5_q;
  logic negative5_q;
  logic dominant5_q;
  logic signed [25:0] bit_term5_q;
  logic signed [TermShiftWidth-1:0] double_shift;
  logic signed [TermShiftWidth-1:0] window_shift;

  assign double_shift = $signed({1'b0, shift4_q, 1'b0});
  assign window_shift = $signed(TermShiftWidth'(meta_q[3].cfg.window));

  always_ff @(posedge clk_i) begin
    prompt5_q <= $unsigned(square4_q[0]) + $unsigned(square4_q[1]);
    noise5_q <= $unsigned(square4_q[2]) + $unsigned(square4_q[3]);
    narrow5_q <= square4_q[0] - square4_q[1];
    place5_q <= double_shift - window_shift - TermShiftWidth'(2);
    negative5_q <= negative4_q;
    dominant5_q <= dominant4_q;
    bit_term5_q <= bit_term4_q;
  end

  assign read_valid_o   = valid_q[4];
  assign read_channel_o = meta_q[4].channel;

  // STAGE 6, TERMS
  logic [63:0] prompt6_q;
  logic [63:0] noise6_q;
  logic [63:0] narrow6_q;
  logic negative6_q;
  logic dominant6_q;
  logic signed [25:0] bit_term6_q;

  always_ff @(posedge clk_i) begin
    prompt6_q   <= place(64'(prompt5_q), place5_q);
    noise6_q    <= place(64'(noise5_q), place5_q);
    narrow6_q   <= place(64'(narrow5_q), place5_q);
    negative6_q <= negative5_q;
    dominant6_q   <= dominant5_q;
    bit_term6_q <= bit_term5_q;
  end

  assign term_o = '{
          channel: meta_q[5].channel,
          generation: meta_q[5].generation,
          index: meta_q[5].index,
          code_epoch: meta_q[5].code_epoch,
          flags: meta_q[5].flags,
          cfg: meta_q[5].cfg,
          negative: negative6_q,
          dominant: dominant6_q,
          bit_term: bit_term6_q,
          prompt_term: prompt6_q,
          noise_term: noise6_q,
          narrow_term: narrow6_q
      };
  assign term_valid_o = valid_q[5];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ValidKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  WindowInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> chan_cfg_i.window <= LockWindowWidth'(LockWindowMax));

  ShiftInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] |-> shift2_q <= ShiftWidth'(AccWidth - ValueWidth));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
