// Testbench for the single-port RAM wrapper with its behavioral array.
module tb_common_ram_sp;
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
  logic [5:0] done;
  tb_ram_sp_checker #(
      .WORDS(16),
      .WIDTH(8)
  ) u_sp_0 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[0])
  );

  tb_ram_sp_checker #(
      .WORDS(100),
      .WIDTH(37)
  ) u_sp_1 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[1])
  );

  tb_ram_sp_checker #(
      .WORDS(256),
      .WIDTH(32)
  ) u_sp_2 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[2])
  );

  tb_ram_sp_checker #(
      .WORDS(1),
      .WIDTH(5)
  ) u_sp_3 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[3])
  );

  tb_ram_sp_checker #(
      .WORDS (64),
      .WIDTH (70),
      .data_t(state_t)
  ) u_sp_4 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[4])
  );

  tb_ram_sp_checker #(
      .WORDS(4096),
      .WIDTH(64)
  ) u_sp_5 (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .finish(finish),
      .done(done[5])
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

    $display("PASS");
    $finish;
  end

endmodule
