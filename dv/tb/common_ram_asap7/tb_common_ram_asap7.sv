// Testbench for both RAM wrappers tiled from ASAP7 macro models.
module tb_common_ram_asap7;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Rams = 15;

  `include "nen_ram_bench.svh"

  // RAMS UNDER TEST
  nen_ram_checker #(.WORDS(256), .WIDTH(256)) u_sp_0 (.done(done[0]), .*);
  nen_ram_checker #(.WORDS(64), .WIDTH(256)) u_sp_1 (.done(done[1]), .*);
  nen_ram_checker #(.WORDS(8192), .WIDTH(36)) u_sp_2 (.done(done[2]), .*);
  nen_ram_checker #(.WORDS(256), .WIDTH(128)) u_sp_3 (.done(done[3]), .*);
  nen_ram_checker #(.WORDS(4096), .WIDTH(64)) u_sp_4 (.done(done[4]), .*);
  nen_ram_checker #(.WORDS(1024), .WIDTH(8)) u_sp_5 (.done(done[5]), .*);
  nen_ram_checker #(.WORDS(300), .WIDTH(20)) u_sp_6 (.done(done[6]), .*);
  nen_ram_checker #(.WORDS(72), .WIDTH(512)) u_sp_7 (.done(done[7]), .*);
  nen_ram_checker #(.WORDS(16), .WIDTH(8)) u_sp_8 (.done(done[8]), .*);
  nen_ram_checker #(.WORDS(128), .WIDTH(64), .SINGLE_PORT(1'b0)) u_1r1w_9 (.done(done[9]), .*);
  nen_ram_checker #(.WORDS(64), .WIDTH(100), .SINGLE_PORT(1'b0)) u_1r1w_10 (.done(done[10]), .*);
  nen_ram_checker #(.WORDS(32), .WIDTH(138), .SINGLE_PORT(1'b0)) u_1r1w_11 (.done(done[11]), .*);
  nen_ram_checker #(.WORDS(8192), .WIDTH(36), .SINGLE_PORT(1'b0)) u_1r1w_12 (.done(done[12]), .*);
  nen_ram_checker #(.WORDS(200), .WIDTH(40), .SINGLE_PORT(1'b0)) u_1r1w_13 (.done(done[13]), .*);
  nen_ram_checker #(.WORDS(16), .WIDTH(8), .SINGLE_PORT(1'b0)) u_1r1w_14 (.done(done[14]), .*);

  // Cheapest macro for each shape, by footprint with halo
  initial begin
    if (u_sp_0.g_sp.u_dut.g_macro.Kind != 0 || u_sp_1.g_sp.u_dut.g_macro.Kind != 1 ||
        u_sp_2.g_sp.u_dut.g_macro.Kind != 2 || u_sp_3.g_sp.u_dut.g_macro.Kind != 3 ||
        u_sp_4.g_sp.u_dut.g_macro.Kind != 4 || u_sp_5.g_sp.u_dut.g_macro.Kind != 5 ||
        u_sp_6.g_sp.u_dut.g_macro.Kind != 5 || u_sp_7.g_sp.u_dut.g_macro.Kind != 0 ||
        u_1r1w_9.g_1r1w.u_dut.g_macro.Kind != 0 || u_1r1w_10.g_1r1w.u_dut.g_macro.Kind != 1 ||
        u_1r1w_11.g_1r1w.u_dut.g_macro.Kind != 2 || u_1r1w_12.g_1r1w.u_dut.g_macro.Kind != 0 ||
        u_1r1w_13.g_1r1w.u_dut.g_macro.Kind != 0) begin
      $fatal(1, "unexpected macro choice");
    end
  end

endmodule
