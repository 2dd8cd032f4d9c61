// Twiddle multiplier of the acquisition FFT with its twiddle address and table pipeline.
module nen_acq_fft_mul #(
    parameter int unsigned SpanLog2 = 13,  // log2 of the span M that the twiddle W_M^e belongs to
    parameter bit Radix4 = 1'b1,  // exponents of a radix-2^2 pair, else of a radix-2 step
    parameter bit Inverse = 1'b0,
    parameter int unsigned SlotWidth = 13,
    parameter int unsigned DataWidth = 24
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        step_i,
    input  logic                        running_i,
    input  logic        [SlotWidth-1:0] reload_i,
    input  logic        [          3:0] size_i,
    input  logic signed [DataWidth-1:0] in_re_i,
    input  logic signed [DataWidth-1:0] in_im_i,
    output logic signed [DataWidth-1:0] out_re_o,
    output logic signed [DataWidth-1:0] out_im_o
);

  localparam int unsigned TableLog2 = 13;  // twiddles t = 0..8191
  localparam int unsigned QuarterLog2 = TableLog2 - 2;
  localparam int unsigned ValueWidth = 15;
  localparam int unsigned TwiddleWidth = 16;
  localparam int unsigned FractionBits = 14;
  localparam int unsigned LowWidth = DataWidth / 2;
  localparam int unsigned HighWidth = DataWidth - LowWidth;
  localparam int unsigned HalfWidth = HighWidth + TwiddleWidth;  // per partial product
  localparam int unsigned ProductWidth = DataWidth + TwiddleWidth;
  localparam int unsigned ExponentWidth = SpanLog2;
  localparam int unsigned IndexWidth = Radix4 ? SpanLog2 - 2 : SpanLog2 - 1;

  typedef logic signed [DataWidth-1:0] rail_t;
  typedef logic signed [TwiddleWidth-1:0] twiddle_t;
  typedef logic signed [HalfWidth:0] half_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // TWIDDLE ADDRESS
  // The address pipeline runs three steps ahead of the data, so reload_i is three positions
  // past the one of the data register.
  logic [SlotWidth-1:0] slot;
  logic [SlotWidth-1:0] position;
  logic [IndexWidth-1:0] index;
  logic [ExponentWidth-1:0] exponent;
  logic [TableLog2-1:0] turn_q;  // t of the twiddle

  nen_acq_fft_slot #(
      .SlotWidth(SlotWidth)
  ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_i),
      .running_i(running_i),
      .reload_i (reload_i),
      .slot_o   (slot)
  );

  assign position = slot & ~({SlotWidth{1'b1}} << size_i);
  assign index = position[IndexWidth-1:0];

  // A pair multiplies quarter (k1, k2) by W_M^(n3 (k1 + 2 k2)), a radix-2 step half k by W_M^(n k).
  if (Radix4) begin : g_pair
    logic k1;
    logic k2;
    assign k1 = position[SpanLog2-1];
    assign k2 = position[SpanLog2-2];
    assign exponent = (k1 ? ExponentWidth'(index) : '0) + (k2 ? ExponentWidth'({index, 1'b0}) : '0);
  end else begin : g_half
    assign exponent = position[SpanLog2-1] ? ExponentWidth'(index) : '0;
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      turn_q <= TableLog2'(exponent) << (TableLog2 - SpanLog2);
    end
  end

  // TWIDDLE TABLE
  logic [ValueWidth-1:0] table_cos;
  logic [ValueWidth-1:0] table_sin;
  logic [ValueWidth-1:0] cos_q;
  logic [ValueWidth-1:0] sin_q;
  logic [1:0] quadrant_q;

  nen_acq_fft_rom u_rom (
      .index_i(turn_q[QuarterLog2-1:0]),
      .cos_o  (table_cos),
      .sin_o  (table_sin)
  );

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      cos_q      <= table_cos;
      sin_q      <= table_sin;
      quadrant_q <= turn_q[TableLog2-1-:2];
    end
  end

  // TWIDDLE SIGNS
  // Quadrant q turns (c, s) by q quarter turns: cos takes -s, -c, +s and sin takes +c, -s, -c for
  // q = 1, 2, 3. The forward twiddle is (c, -s), so each rail needs one magnitude and one sign.
  twiddle_t re_magnitude;
  twiddle_t im_magnitude;
  logic re_negative;
  logic im_negative;
  twiddle_t tw_re_q;
  twiddle_t tw_im_q;

  assign re_magnitude = TwiddleWidth'(quadrant_q[0] ? sin_q : cos_q);
  assign im_magnitude = TwiddleWidth'(quadrant_q[0] ? cos_q : sin_q);
  assign re_negative  = quadrant_q[0] ^ quadrant_q[1];
  assign im_negative  = quadrant_q[1] ^ !Inverse;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      tw_re_q <= re_negative ? -re_magnitude : re_magnitude;
      tw_im_q <= im_negative ? -im_magnitude : im_magnitude;
    end
  end

  // DATA ALIGNMENT
  rail_t z_re_q;
  rail_t z_im_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      z_re_q <= in_re_i;
      z_im_q <= in_im_i;
    end
  end

  // PARTIAL PRODUCTS
  // Each rail splits into a signed high and an unsigned low half, so every product is 12 x 16.
  half_t rr_high_q, rr_low_q;  // z.re * w.re
  half_t ii_high_q, ii_low_q;  // z.im * w.im
  half_t ri_high_q, ri_low_q;  // z.re * w.im
  half_t ir_high_q, ir_low_q;  // z.im * w.re

  typedef logic signed [HighWidth-1:0] high_t;
  typedef logic signed [LowWidth:0] low_t;

  high_t re_high;
  high_t im_high;
  low_t  re_low;
  low_t  im_low;

  assign re_high = z_re_q[DataWidth-1:LowWidth];
  assign im_high = z_im_q[DataWidth-1:LowWidth];
  assign re_low  = {1'b0, z_re_q[LowWidth-1:0]};
  assign im_low  = {1'b0, z_im_q[LowWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      rr_high_q <= re_high * tw_re_q;
      rr_low_q  <= re_low * tw_re_q;
      ii_high_q <= im_high * tw_im_q;
      ii_low_q  <= im_low * tw_im_q;
      ri_high_q <= re_high * tw_im_q;
      ri_low_q  <= re_low * tw_im_q;
      ir_high_q <= im_high * tw_re_q;
      ir_low_q  <= im_low * tw_re_q;
    end
  end

  // PRODUCTS
  product_t rr_q;
  product_t ii_q;
  product_t ri_q;
  product_t ir_q;

  function automatic product_t join_parts(half_t high, half_t low);
    return (product_t'(high) <<< LowWidth) + product_t'(low);
  endfunction

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      rr_q <= join_parts(rr_high_q, rr_low_q);
      ii_q <= join_parts(ii_high_q, ii_low_q);
      ri_q <= join_parts(ri_high_q, ri_low_q);
      ir_q <= join_parts(ir_high_q, ir_low_q);
    end
  end

  // SUMS
  product_t sum_re_q;
  product_t sum_im_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      sum_re_q <= rr_q - ii_q;
      sum_im_q <= ri_q + ir_q;
    end
  end

  // ROUNDING
  // (v + 2^13) >>> 14 is v >>> 14 plus bit 13 of v.
  rail_t out_re_q;
  rail_t out_im_q;

  // The rounding bit is zero-extended by a concatenation, because Yosys with slang sign-extends a size
  // cast of a bit-select of a signed argument and so subtracted it in synthesis.
  function automatic rail_t round_rail(product_t sum);
    logic signed [ProductWidth-FractionBits-1:0] whole;
    whole = sum[ProductWidth-1:FractionBits];
    return rail_t'(whole + {{(ProductWidth - FractionBits - 1) {1'b0}}, sum[FractionBits-1]});
  endfunction

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      out_re_q <= round_rail(sum_re_q);
      out_im_q <= round_rail(sum_im_q);
    end
  end

  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  SpanInRange :
  assert property (@(posedge clk_i) SpanLog2 <= TableLog2 && SpanLog2 >= (Radix4 ? 4 : 2));

  // A pair's exponent stays below 3M/4, so its twiddles never reach the fourth quadrant.
  PairQuadrants :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_i && step_i && Radix4 |-> 32'(exponent) < 3 * 2 ** (SpanLog2 - 2));
`endif

endmodule
