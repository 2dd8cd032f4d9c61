// Testbench for the single-port RAM wrapper with its behavioral array.
module tb_common_ram_sp;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Rams = 6;

  `include "nen_ram_bench.svh"

  // RAMS UNDER TEST
  nen_ram_checker #(.WORDS(16), .WIDTH(8)) u_sp_0 (.done(done[0]), .*);
  nen_ram_checker #(.WORDS(100), .WIDTH(37)) u_sp_1 (.done(done[1]), .*);
  nen_ram_checker #(.WORDS(256), .WIDTH(32)) u_sp_2 (.done(done[2]), .*);
  nen_ram_checker #(.WORDS(1), .WIDTH(5)) u_sp_3 (.done(done[3]), .*);
  nen_ram_checker #(.WORDS(64), .WIDTH(70), .data_t(state_t)) u_sp_4 (.done(done[4]), .*);
  nen_ram_checker #(.WORDS(4096), .WIDTH(64)) u_sp_5 (.done(done[5]), .*);

endmodule
