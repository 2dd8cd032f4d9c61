// Band FIFO crossing with the sample clock 100 ppm fast, then slow, against the core.
module tb_fe_cdc;

  import nen_pkg::*;

  localparam real FeRfPpm = 100.0;
  localparam int unsigned FeRfSeed = 11;
  localparam longint FeWatchdogCycles = 2_000_000;
  localparam longint unsigned SamplesPerRun = 40000;
  localparam string GenArgs = "--seed 4 --no-agc --gain 3.0";

`define NEN_FE_MONITOR
  `include "dv/common/nen_fe_bench.svh"

  longint pops;
  int unsigned max_occupancy;

  always @(posedge clk) begin
    if (rst_n) begin
      check(!time_lost, "time lost without a band reset");
      if (dut.fifo_pop) pops++;
    end
  end

  // Occupancy seen by the write side, to show the FIFO is exercised but never full.
  function automatic logic [3:0] gray_to_binary(logic [3:0] gray);
    return {gray[3], ^gray[3:2], ^gray[3:1], ^gray[3:0]};
  endfunction

  always @(posedge sample_clk) begin
    logic [3:0] used;
    used = dut.u_fifo.wr_ptr_q - gray_to_binary(dut.u_fifo.rd_gray_sync);
    if (32'(used) > max_occupancy) max_occupancy = 32'(used);
  end

  task automatic run_and_check(real ppm, longint unsigned count);
    u_rf.set_ppm(ppm);
    samples(count);
    $display("ppm %.0f: %0d samples, %0d outputs so far, %0d FIFO pops", ppm, count,
             u_monitor.outputs, pops);
  endtask

  initial begin
    fe_start(GenArgs, 5, 7);

    run_and_check(100.0, SamplesPerRun);
    run_and_check(-100.0, SamplesPerRun);
    run_and_check(37.0, SamplesPerRun / 4);

    // drain and account for every index
    u_rf.stop_clock = 1'b1;
    repeat (100) @(posedge clk);
    check(u_monitor.last_index == u_monitor.edge_index - 2, $sformatf(
          "last index %0d of %0d captured", u_monitor.last_index, u_monitor.edge_index));
    check(u_monitor.outputs == u_monitor.edge_index - 1, "every captured index delivered once");
    check(u_monitor.fills == u_monitor.first_index, "only the leading fill is overflow");
    check(status.dropped == FeCountWidth'(u_monitor.first_index),
          "dropped only before the write side opened");
    check(status.overflows == FeCountWidth'(u_monitor.fills), "overflow counter");
    check(status.gaps == FeCountWidth'(u_monitor.gaps) && u_monitor.gaps > 100, "gap counter");
    check(status.restarts == '0 && band_gen == '0 && !status.discontinuity, "no restart or event");
    check(pops == longint'(u_monitor.outputs - u_monitor.fills), "one pop per FIFO index");
    check(pops > 64 * 16, "every pointer wrapped");
    check(max_occupancy >= 1 && max_occupancy < 8, $sformatf("FIFO occupancy %0d", max_occupancy));
    $display("max FIFO occupancy %0d, monitor checks %0d, checks %0d", max_occupancy,
             u_monitor.checks, checks);
    if (checks == 0 || u_monitor.checks == 0) $fatal(1, "no checks");
    $display("PASS");
    $finish;
  end

endmodule
