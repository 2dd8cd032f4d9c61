// Radix-2 single-path delay feedback butterfly of the acquisition FFT, with an optional j rotation.
module nen_acq_fft_stage #(
    parameter int unsigned DelayLog2 = 0,
    parameter int unsigned Rotation  = 0,   // 0 none, 1 times -j (forward), 2 times +j (inverse)
    parameter int unsigned SlotWidth = 13,
    parameter int unsigned DataWidth = 24
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        step_i,
    input  logic                        running_i,
    input  logic        [SlotWidth-1:0] reload_i,
    input  logic        [          3:0] size_i,     // log2 of the block length
    input  logic signed [DataWidth-1:0] in_re_i,
    input  logic signed [DataWidth-1:0] in_im_i,
    output logic signed [DataWidth-1:0] out_re_o,
    output logic signed [DataWidth-1:0] out_im_o
);

  localparam int unsigned RotateNone = 0;
  localparam int unsigned RotateForward = 1;
  localparam int unsigned RotateInverse = 2;
  // The forward rotation follows the half of the stage before, the inverse one the half of the stage after.
  localparam int unsigned RotationBit = (Rotation == RotateForward) ? DelayLog2 + 1 :
      (Rotation == RotateInverse) ? DelayLog2 - 1 : DelayLog2;

  logic [SlotWidth-1:0] slot;
  logic [SlotWidth-1:0] mask;
  logic [SlotWidth-1:0] position;
  logic active;
  logic second;
  logic rotate;
  logic signed [DataWidth-1:0] held_re;
  logic signed [DataWidth-1:0] held_im;
  logic signed [DataWidth-1:0] cross_re;  // in_i after the rotation, re part
  logic signed [DataWidth-1:0] cross_im;
  logic negate_re;
  logic negate_im;
  logic signed [DataWidth-1:0] sum_re;
  logic signed [DataWidth-1:0] sum_im;
  logic signed [DataWidth-1:0] diff_re;
  logic signed [DataWidth-1:0] diff_im;
  logic signed [DataWidth-1:0] feed_re;
  logic signed [DataWidth-1:0] feed_im;
  logic signed [DataWidth-1:0] out_re_q;
  logic signed [DataWidth-1:0] out_im_q;

  // POSITION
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

  assign mask = ~({SlotWidth{1'b1}} << size_i);
  assign position = slot & mask;
  assign active = (DelayLog2 < 32'(size_i));
  assign second = position[DelayLog2];
  assign rotate = (Rotation != RotateNone) && position[RotationBit];

  // BUTTERFLY
  // Times -j swaps the rails and subtracts the real part, times +j subtracts the imaginary one,
  // so the rotation only picks operands and the sign of each adder.
  always_comb begin
    cross_re  = in_re_i;
    cross_im  = in_im_i;
    negate_re = 1'b0;
    negate_im = 1'b0;
    if (rotate) begin
      cross_re  = in_im_i;
      cross_im  = in_re_i;
      negate_re = (Rotation == RotateInverse);
      negate_im = (Rotation == RotateForward);
    end
  end

  assign sum_re  = negate_re ? held_re - cross_re : held_re + cross_re;
  assign sum_im  = negate_im ? held_im - cross_im : held_im + cross_im;
  assign diff_re = negate_re ? held_re + cross_re : held_re - cross_re;
  assign diff_im = negate_im ? held_im + cross_im : held_im - cross_im;
  assign feed_re = second ? diff_re : in_re_i;
  assign feed_im = second ? diff_im : in_im_i;

  // DELAY LINE
  nen_acq_fft_delay #(
      .DepthLog2(DelayLog2),
      .Width    (2 * DataWidth)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .shift_i(step_i && active),
      .data_i ({feed_re, feed_im}),
      .data_o ({held_re, held_im})
  );

  // OUTPUT
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      if (!active) begin
        out_re_q <= in_re_i;
        out_im_q <= in_im_i;
      end else if (second) begin
        out_re_q <= sum_re;
        out_im_q <= sum_im;
      end else begin
        out_re_q <= held_re;
        out_im_q <= held_im;
      end
    end
  end

  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  SizeKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_i |-> !$isunknown(size_i));
`endif

endmodule
