// Recovery of the band FIFO from overflow bursts with the sample clock 100 ppm fast.
module tb_fe_overflow;

  import nen_pkg::*;

  localparam real Ppm = 100.0;
  localparam real FeRfPpm = Ppm;
  localparam int unsigned FeRfSeed = 17;
  localparam longint FeWatchdogCycles = 2_000_000;
  localparam string GenArgs = "--seed 6 --no-agc --gain 3.0";
  localparam longint unsigned BurstEdges = 80;
  localparam longint unsigned SettleSamples = 3000;
  // Core cycles per sample at 48 MHz + 100 ppm, less the four a sequencer pass may cost per index
  localparam real MarginPerSample = 384.0 / (48.0 * (1.0 + Ppm * 1.0e-6)) - 4.0;
  localparam int unsigned EntriesInHand = 10;  // FIFO, sequencer and one written at the burst end
  localparam longint unsigned SyncSamples = 3;  // read pointer crossing into the sample domain

`define NEN_FE_MONITOR
  `include "dv/common/nen_fe_bench.svh"

  always @(posedge clk) begin
    if (rst_n) begin
      check(!time_lost && !dut.seq_restart, "time lost or restart without a reset");
    end
  end

  // DROPS AT THE FIFO WRITE PORT
  bit dropped[longint unsigned];
  longint unsigned last_drop;
  longint unsigned drops;

  always @(posedge sample_clk) begin
    if (sample_rst_n && dut.wr_valid && !dut.wr_ready) begin
      dropped[dut.wr_data.index] = 1'b1;
      last_drop = dut.wr_data.index;
      drops++;
    end
  end

  // FILLS AGAINST DROPS
  // Every overflow sample must stand for an index refused by the FIFO, and every other sample for
  // an index it accepted. The longest run of fills sets the backlog bound of the recovery check.
  longint unsigned fills;
  int unsigned fill_run;
  int unsigned longest_run;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out.overflow) begin
        check(dropped.exists(out.index), $sformatf("fill at index %0d, never dropped", out.index));
        fills++;
        fill_run++;
        if (fill_run > longest_run) longest_run = fill_run;
      end else begin
        check(!dropped.exists(out.index), $sformatf("index %0d dropped but delivered", out.index));
        fill_run = 0;
      end
    end
  end

  // After the burst the sequencer spends at most four cycles per index against the sample
  // period, so the backlog it holds at the burst end is gone within a known number of samples.
  function automatic longint unsigned recovery_bound(int unsigned missing);
    return longint'($ceil(real'(EntriesInHand * (missing + 5)) / MarginPerSample)) + SyncSamples;
  endfunction

  // SCENARIOS
  task automatic burst(real speedup, longint unsigned edges);
    longint unsigned drops0;
    longint unsigned burst_end;
    longint unsigned bound;
    longint unsigned after;
    drops0 = drops;
    longest_run = 0;
    u_rf.set_ppm((speedup * (1.0 + Ppm * 1.0e-6) - 1.0) * 1.0e6);
    samples(edges);
    u_rf.set_ppm(Ppm);
    burst_end = u_monitor.edge_index - 1;
    samples(SettleSamples);
    bound = recovery_bound(longest_run);
    after = (last_drop > burst_end) ? last_drop - burst_end : 0;
    check(drops > drops0, $sformatf("%.1fx burst dropped nothing", speedup));
    check(after <= bound, $sformatf(
          "%.1fx burst: last drop %0d samples after its end, bound %0d (longest fill %0d)",
          speedup,
          after,
          bound,
          longest_run
          ));
    $display("%.1fx burst of %0d edges: %0d dropped, last %0d samples after the end, bound %0d",
             speedup, edges, drops - drops0, after, bound);
  endtask

  task automatic held_off(longint unsigned count);
    longint unsigned drops0;
    longint unsigned stall_end;
    longint unsigned bound;
    longint unsigned after;
    drops0 = drops;
    longest_run = 0;
    clk_run = 1'b0;
    samples(count);
    clk_run   = 1'b1;
    stall_end = u_monitor.edge_index - 1;
    samples(SettleSamples);
    bound = recovery_bound(longest_run);
    after = (last_drop > stall_end) ? last_drop - stall_end : 0;
    check(drops - drops0 >= count - 16, $sformatf("stall dropped %0d", drops - drops0));
    check(after <= bound, $sformatf(
          "stall: last drop %0d samples after its end, bound %0d (longest fill %0d)",
          after,
          bound,
          longest_run
          ));
    $display("stall of %0d samples: %0d dropped, last %0d samples after the end, bound %0d", count,
             drops - drops0, after, bound);
  endtask

  initial begin
    fe_start(GenArgs, 5, 7);
    samples(2000);

    burst(4.0, BurstEdges);
    burst(3.0, BurstEdges);
    burst(6.0, BurstEdges);
    burst(8.0, BurstEdges);
    burst(4.0, 4 * BurstEdges);
    held_off(40);
    held_off(300);

    // drain and account for every index
    u_rf.stop_clock = 1'b1;
    repeat (100) @(posedge clk);
    check(u_monitor.last_index == u_monitor.edge_index - 2, $sformatf(
          "last index %0d of %0d captured", u_monitor.last_index, u_monitor.edge_index));
    check(u_monitor.outputs == u_monitor.edge_index - 1, "every captured index delivered once");
    check(fills == u_monitor.fills && fills == longint'(dropped.size()), $sformatf(
          "%0d fills for %0d dropped indices", fills, dropped.size()));
    check(status.dropped == FeCountWidth'(drops), "drop counter");
    check(status.overflows == FeCountWidth'(fills), "overflow counter");
    check(status.gaps == FeCountWidth'(u_monitor.gaps) && u_monitor.gaps > 50, "gap counter");
    check(status.restarts == '0 && band_gen == '0, "no restart or event");
    $display("%0d outputs, %0d fills, monitor checks %0d, checks %0d", u_monitor.outputs, fills,
             u_monitor.checks, checks);
    if (checks == 0 || u_monitor.checks == 0) $fatal(1, "no checks");
    $display("PASS");
    $finish;
  end

endmodule
