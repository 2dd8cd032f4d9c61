// Testbench for the single-clock FIFO at several depths with random valid and ready.
module tb_common_fifo_sync;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Resets = 8;
  localparam int unsigned TbHalfPeriod = 1302;
  localparam longint unsigned TbWatchdogCycles = 2 * Cycles;

  `include "nen_tb_base.svh"

  typedef struct packed {
    logic [6:0]  channel;
    logic [31:0] value;
    logic        last;
  } record_t;

  int unsigned in_percent = 50;
  int unsigned out_percent = 50;
  logic checking = 1'b0;

  nen_stream_checker #(.data_t(record_t), .DEPTH(4)) u_four (.*);
  nen_stream_checker #(.data_t(logic [8:0]), .DEPTH(3)) u_three (.*);
  nen_stream_checker #(.data_t(logic [99:0]), .DEPTH(1)) u_one (.*);
  nen_stream_checker #(.data_t(logic [4:0]), .DEPTH(16)) u_sixteen (.*);

  task automatic check_counts(input string name, input int unsigned pushes, input int unsigned pops,
                              input int unsigned fulls, input int unsigned both,
                              input int unsigned resets, input int unsigned firsts);
    $display("%s: %0d written, %0d read, %0d full, %0d both, %0d resets", name, pushes, pops,
             fulls, both, resets);
    // A depth of one never reads and writes in one cycle, because ready ignores the read.
    if (pops < 10000 || fulls < 100 || (both < 100 && name != "depth 1")) begin
      $fatal(1, "%s: traffic too thin", name);
    end
    if (resets != Resets + 1 || firsts != resets) $fatal(1, "%s: %0d first accesses", name, firsts);
  endtask

  initial begin
    tb_reset(1, 3, 500);
    checking = 1'b1;

    for (int unsigned step = 0; step < 40; step++) begin
      in_percent  = $urandom_range(100, 5);
      out_percent = $urandom_range(100, 5);
      repeat (Cycles / 40) @(posedge clk);
      if (step % 5 == 2) begin
        #($urandom_range(2000, 100));
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #($urandom_range(2000, 100));
        rst_n = 1'b1;
      end
    end

    check_counts("depth 4", u_four.pushes, u_four.pops, u_four.full_cycles, u_four.both_cycles,
                 u_four.resets, u_four.first_accesses);
    check_counts("depth 3", u_three.pushes, u_three.pops, u_three.full_cycles, u_three.both_cycles,
                 u_three.resets, u_three.first_accesses);
    check_counts("depth 1", u_one.pushes, u_one.pops, u_one.full_cycles, u_one.both_cycles,
                 u_one.resets, u_one.first_accesses);
    check_counts("depth 16", u_sixteen.pushes, u_sixteen.pops, u_sixteen.full_cycles,
                 u_sixteen.both_cycles, u_sixteen.resets, u_sixteen.first_accesses);
    $display("PASS");
    $finish;
  end

endmodule
