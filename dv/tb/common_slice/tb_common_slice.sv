// Testbench for the valid and ready register slice and the request and grant slice.
module tb_common_slice;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned Resets = 6;
  localparam int unsigned TbHalfPeriod = 1302;
  localparam longint unsigned TbWatchdogCycles = 2 * Cycles;

  `include "nen_tb_base.svh"

  int unsigned in_percent = 50;
  int unsigned out_percent = 50;
  logic checking = 1'b0;

  typedef struct packed {
    logic [6:0]   channel;
    logic [383:0] value;
    logic         last;
  } record_t;

  nen_stream_checker #(.data_t(record_t), .SLICE(1'b1)) u_wide (.*);
  nen_stream_checker #(.data_t(logic [0:0]), .SLICE(1'b1)) u_bit (.*);

  tb_slice_grant_checker #(
      .PORTS  (8),
      .LATENCY(3)
  ) u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(in_percent),
      .grant_percent  (out_percent),
      .checking       (checking)
  );

  tb_slice_grant_checker #(
      .PORTS  (1),
      .LATENCY(2)
  ) u_grant_one (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(in_percent),
      .grant_percent  (out_percent),
      .checking       (checking)
  );

  task automatic check_slice(input string name, input int unsigned pushes, input int unsigned pops,
                             input int unsigned fulls, input int unsigned both,
                             input int unsigned withdrawn, input int unsigned resets,
                             input int unsigned firsts);
    $display("%s: %0d in, %0d out, %0d full, %0d both, %0d withdrawn, %0d resets", name, pushes,
             pops, fulls, both, withdrawn, resets);
    if (pops < 10000 || fulls < 100 || both < 1000 || withdrawn < 100) begin
      $fatal(1, "%s: traffic too thin", name);
    end
    if (resets != Resets + 1 || firsts != resets) $fatal(1, "%s: %0d first accesses", name, firsts);
  endtask

  task automatic check_grant(input string name, input int unsigned grants,
                             input int unsigned responses, input int unsigned fastest,
                             input int unsigned shortest_gap, input int unsigned back_to_back);
    $display(
        "%s: %0d grants, %0d responses, fastest grant %0d cycles, shortest gap %0d (%0d times)",
        name, grants, responses, fastest, shortest_gap, back_to_back);
    if (grants < 5000 || responses + 20 < grants || back_to_back < 100) begin
      $fatal(1, "%s: traffic too thin", name);
    end
    // A request crosses one register to the arbiter and its grant one register back.
    if (fastest != 2 || shortest_gap != 3) $fatal(1, "%s: grant timing", name);
  endtask

  initial begin
    tb_reset(1, 3, 500);
    checking = 1'b1;

    for (int unsigned step = 0; step < 30; step++) begin
      in_percent  = (step % 6 == 0) ? 100 : $urandom_range(100, 5);
      out_percent = (step % 6 == 0) ? 100 : $urandom_range(100, 5);
      repeat (Cycles / 30) @(posedge clk);
      if (step % 5 == 2) begin
        tb_reset($urandom_range(2000, 100), $urandom_range(3, 1), $urandom_range(2000, 100));
      end
    end

    check_slice("wide slice", u_wide.pushes, u_wide.pops, u_wide.full_cycles, u_wide.both_cycles,
                u_wide.withdrawn, u_wide.resets, u_wide.first_accesses);
    check_slice("one-bit slice", u_bit.pushes, u_bit.pops, u_bit.full_cycles, u_bit.both_cycles,
                u_bit.withdrawn, u_bit.resets, u_bit.first_accesses);
    check_grant("eight ports", u_grant.grants, u_grant.responses, u_grant.fastest,
                u_grant.shortest_gap, u_grant.back_to_back);
    check_grant("one port", u_grant_one.grants, u_grant_one.responses, u_grant_one.fastest,
                u_grant_one.shortest_gap, u_grant_one.back_to_back);
    $display("PASS");
    $finish;
  end

endmodule
