// Testbench for the one-read one-write RAM wrapper with its behavioral array.
module tb_common_ram_1r1w;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Rams = 5;

  `include "nen_ram_bench.svh"

  // RAMS UNDER TEST
  nen_ram_checker #(.WORDS(16), .WIDTH(8), .SINGLE_PORT(1'b0)) u_1r1w_0 (.done(done[0]), .*);
  nen_ram_checker #(.WORDS(72), .WIDTH(100), .SINGLE_PORT(1'b0)) u_1r1w_1 (.done(done[1]), .*);
  nen_ram_checker #(.WORDS(1024), .WIDTH(36), .SINGLE_PORT(1'b0)) u_1r1w_2 (.done(done[2]), .*);
  nen_ram_checker #(.WORDS(2), .WIDTH(3), .SINGLE_PORT(1'b0)) u_1r1w_3 (.done(done[3]), .*);
  nen_ram_checker #(.WORDS(48), .WIDTH(70), .data_t(state_t), .SINGLE_PORT(1'b0))
      u_1r1w_4 (.done(done[4]), .*);

endmodule
