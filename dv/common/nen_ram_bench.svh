// Clock, resets, the wide word type and the end of a RAM wrapper testbench. The module sets Rams,
// its number of nen_ram_checker instances, before the include and connects their done outputs.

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
  logic [Rams-1:0] done;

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
