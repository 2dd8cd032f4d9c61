// Inverted clock for registers on the falling edge that need an asynchronous reset.
module nen_clk_inv (
    input  logic clk_i,
    output logic clk_no
);

  // ASAP7 has falling-edge flops only without a reset, so a reset register on the falling edge
  // runs on the rising edge of this clock instead.
  assign clk_no = ~clk_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  Inverted :
  assert property (@(clk_i) clk_no == !clk_i);
`endif

endmodule
