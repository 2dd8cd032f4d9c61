// Gain product of the loop engine, a 17 x 16 multiply placed by a shift into a 64-bit term.
module nen_loop_mul
  import nen_pkg::*;
#(
    localparam int unsigned AWidth = 17,
    localparam int unsigned BWidth = LoopMantWidth,
    localparam int unsigned ShiftWidth = LoopShiftWidth + 1,
    localparam int unsigned ResultWidth = LoopStateWidth
) (
    input  logic                          clk_i,
    input  logic signed [     AWidth-1:0] a_i,
    input  logic signed [     BWidth-1:0] b_i,
    input  logic        [ ShiftWidth-1:0] shift_i,  // result = floor(a * b * 2^(shift - 16))
    output logic        [ResultWidth-1:0] result_o
);

  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned FrameWidth = ResultWidth + 16;
  localparam int unsigned MaxShift = FrameWidth - 1;

  logic signed [ProductWidth-1:0] product_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [FrameWidth-1:0] coarse_q;
  logic [2:0] fine_q;
  logic [FrameWidth-1:0] coarse;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below 2^16 are the floored fraction
  logic [FrameWidth-1:0] fine;
  /* verilator lint_on UNUSEDSIGNAL */

  // PRODUCT
  always_ff @(posedge clk_i) begin
    product_q <= a_i * b_i;
    shift_q   <= shift_i;
  end

  // COARSE SHIFT
  // Bits above the frame only affect bits of the product that the result drops.
  assign coarse = FrameWidth'($signed(product_q)) << {shift_q[ShiftWidth-1:3], 3'b000};

  always_ff @(posedge clk_i) begin
    coarse_q <= coarse;
    fine_q   <= shift_q[2:0];
  end

  // FINE SHIFT
  assign fine = coarse_q << fine_q;

  always_ff @(posedge clk_i) begin
    result_o <= fine[FrameWidth-1:16];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ShiftInRange :
  assert property (@(posedge clk_i) !$isunknown(shift_i) |-> 32'(shift_i) <= MaxShift);
`endif

endmodule
