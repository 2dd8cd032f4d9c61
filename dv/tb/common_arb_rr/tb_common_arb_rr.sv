// Testbench for the round-robin arbiter at several sizes.
module tb_common_arb_rr;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned TbHalfPeriod = 1302;
  localparam longint unsigned TbWatchdogCycles = 2 * Cycles;

  `include "nen_tb_base.svh"

  int unsigned density = 50;
  int unsigned holding = 100;
  logic checking = 1'b0;

  tb_arb_rr_checker #(.N(1)) u_one (.*);
  tb_arb_rr_checker #(.N(2)) u_two (.*);
  tb_arb_rr_checker #(.N(5)) u_five (.*);
  tb_arb_rr_checker #(.N(8)) u_eight (.*);
  tb_arb_rr_checker #(.N(13)) u_thirteen (.*);

  task automatic check_counts(input string name, input int unsigned n, input int unsigned grants,
                              input int unsigned contended, input int unsigned longest_wait);
    $display("%s: %0d grants, %0d contended, longest wait %0d cycles", name, grants, contended,
             longest_wait);
    if (grants < Cycles / 4 || (n > 1 && (contended < 1000 || longest_wait != n - 1))) begin
      $fatal(1, "%s: traffic too thin", name);
    end
  endtask

  initial begin
    tb_reset(1, 3, 500);
    checking = 1'b1;

    for (int unsigned step = 0; step < 50; step++) begin
      density = (step % 10 == 0) ? 100 : $urandom_range(100, 5);
      holding = $urandom_range(100, 50);
      repeat (Cycles / 50) @(posedge clk);
      if (step % 10 == 7) begin
        #($urandom_range(2000, 100));
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #($urandom_range(2000, 100));
        rst_n = 1'b1;
      end
    end

    check_counts("1 requester", 1, u_one.grants, u_one.contended, u_one.longest_wait);
    check_counts("2 requesters", 2, u_two.grants, u_two.contended, u_two.longest_wait);
    check_counts("5 requesters", 5, u_five.grants, u_five.contended, u_five.longest_wait);
    check_counts("8 requesters", 8, u_eight.grants, u_eight.contended, u_eight.longest_wait);
    check_counts("13 requesters", 13, u_thirteen.grants, u_thirteen.contended,
                 u_thirteen.longest_wait);
    $display("PASS");
    $finish;
  end

endmodule
