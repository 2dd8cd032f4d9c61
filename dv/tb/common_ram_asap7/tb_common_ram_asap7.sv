// Testbench for both RAM wrappers tiled from ASAP7 macro models.
module tb_common_ram_asap7;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned TbHalfPeriod = 1302;
  localparam longint unsigned TbWatchdogCycles = 400000;

  typedef struct packed {
    logic [47:0] phase;
    logic [15:0] chip;
    logic [5:0]  flags;
  } state_t;

  `include "nen_tb_base.svh"

  logic pause = 1'b0;
  logic finish = 1'b0;

  // RAMS UNDER TEST
  logic [14:0] done;
  tb_ram_sp_checker #(
      .WORDS(256),
      .WIDTH(256)
  ) u_sp_0 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[0])
  );

  tb_ram_sp_checker #(
      .WORDS(64),
      .WIDTH(256)
  ) u_sp_1 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[1])
  );

  tb_ram_sp_checker #(
      .WORDS(8192),
      .WIDTH(36)
  ) u_sp_2 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[2])
  );

  tb_ram_sp_checker #(
      .WORDS(256),
      .WIDTH(128)
  ) u_sp_3 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[3])
  );

  tb_ram_sp_checker #(
      .WORDS(4096),
      .WIDTH(64)
  ) u_sp_4 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[4])
  );

  tb_ram_sp_checker #(
      .WORDS(1024),
      .WIDTH(8)
  ) u_sp_5 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[5])
  );

  tb_ram_sp_checker #(
      .WORDS(300),
      .WIDTH(20)
  ) u_sp_6 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[6])
  );

  tb_ram_sp_checker #(
      .WORDS(72),
      .WIDTH(512)
  ) u_sp_7 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[7])
  );

  tb_ram_sp_checker #(
      .WORDS(16),
      .WIDTH(8)
  ) u_sp_8 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[8])
  );

  tb_ram_1r1w_checker #(
      .WORDS(128),
      .WIDTH(64)
  ) u_1r1w_9 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[9])
  );

  tb_ram_1r1w_checker #(
      .WORDS(64),
      .WIDTH(100)
  ) u_1r1w_10 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[10])
  );

  tb_ram_1r1w_checker #(
      .WORDS(32),
      .WIDTH(138)
  ) u_1r1w_11 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[11])
  );

  tb_ram_1r1w_checker #(
      .WORDS(8192),
      .WIDTH(36)
  ) u_1r1w_12 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[12])
  );

  tb_ram_1r1w_checker #(
      .WORDS(200),
      .WIDTH(40)
  ) u_1r1w_13 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[13])
  );



  tb_ram_1r1w_checker #(
      .WORDS(16),
      .WIDTH(8)
  ) u_1r1w_14 (
      .clk   (clk),
      .rst_n (rst_n),
      .pause (pause),
      .finish(finish),
      .done  (done[14])
  );

  // RESETS
  // Requests pause around each reset, which is released between a rising and
  // a falling edge so that the next cycle carries an access.
  initial begin
    tb_reset(1, 3, 500);

    repeat (4) begin
      repeat ($urandom_range(6000, 2000)) @(posedge clk);
      pause = 1'b1;
      repeat (2) @(posedge clk);
      tb_reset($urandom_range(2500, 100), $urandom_range(3, 1), $urandom_range(1200, 100));
      pause = 1'b0;
    end
    finish = 1'b1;
  end

  initial begin
    wait (&done);
    // Cheapest macro for each shape, by footprint with halo
    if (u_sp_0.u_dut.g_macro.Kind != 0 || u_sp_1.u_dut.g_macro.Kind != 1 ||
        u_sp_2.u_dut.g_macro.Kind != 2 || u_sp_3.u_dut.g_macro.Kind != 3 ||
        u_sp_4.u_dut.g_macro.Kind != 4 || u_sp_5.u_dut.g_macro.Kind != 5 ||
        u_sp_6.u_dut.g_macro.Kind != 5 || u_sp_7.u_dut.g_macro.Kind != 0 ||
        u_1r1w_9.u_dut.g_macro.Kind != 0 || u_1r1w_10.u_dut.g_macro.Kind != 1 ||
        u_1r1w_11.u_dut.g_macro.Kind != 2 || u_1r1w_12.u_dut.g_macro.Kind != 0 ||
        u_1r1w_13.u_dut.g_macro.Kind != 0) begin
      $fatal(1, "unexpected macro choice");
    end
    $display("PASS");
    $finish;
  end

endmodule
