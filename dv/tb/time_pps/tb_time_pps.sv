// Time base, steering and PPS of nen_time against the reference model, cycle by cycle.
`timescale 1ns / 1ps

module tb_time_pps;
  import nen_pkg::*;
  import time_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam longint unsigned SamplesPerSecond = 48_000_000;

  `include "nen_time_bench.svh"

  assign rec_ready = 1'b1;

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  time_ref model = new();
  longint unsigned checks = 0;
  longint unsigned cycles = 0;
  int unsigned edges = 0;
  int unsigned late_edges = 0;
  int unsigned edges_in_step = 0;
  logic in_reset = 1'b1;
  int unsigned epochs_checked = 0;

  task automatic fail(string what);
    $display("last edge %0d, last PPS commit %0d, rate %h", model.last_edge, model.last_pps_commit,
             model.rate);
    $fatal(1, "cycle %0d: %s", model.m, what);
  endtask

  always @(posedge clk) begin
    string mismatch;
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
    if (!in_reset) begin
      if (time_base !== time_t'(model.tb)) begin
        fail($sformatf("time base %h, expected %h", time_base, model.tb));
      end
      if (pps_edge !== model.edge_now) begin
        fail($sformatf(
             "PPS edge %b, expected %b (tb %h target %h)",
             pps_edge,
             model.edge_now,
             model.tb,
             model.target
             ));
      end
      if (pps !== model.pps_level) begin
        fail($sformatf("PPS level %b, expected %b", pps, model.pps_level));
      end
      checks += 3;
      if (model.edge_now) begin
        edges++;
        if (model.late) late_edges++;
        if (pps_error !== model.error || status.pps_late !== model.late) begin
          fail($sformatf(
               "PPS error %h late %b, expected %h %b",
               pps_error,
               status.pps_late,
               model.error,
               model.late
               ));
        end
        checks++;
      end
      if (status.pps_count !== model.edge_count || (model.edge_count != 0 &&
          (status.pps_time !== time_t'(model.edge_time) || status.pps_error !== model.error))) begin
        fail("PPS status registers");
      end
      if (status.pps_next !== time_t'(model.instant) && longint'(model.m) > model.last_pps_commit + 8 &&
          longint'(model.m) > model.last_edge + 4) begin
        fail($sformatf("next instant %h, expected %h", status.pps_next, model.instant));
      end
      checks += 2;

      // epoch schedule
      mismatch = epoch_mismatch();
      if (mismatch != "") fail(mismatch);
      if (epoch.valid) epochs_checked++;
      checks++;
      model.advance();
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // a commit in the current cycle, recorded in the model
  task automatic do_commit(commit_t c);
    commit = '0;
    if (c.rate_valid) begin
      cfg.rate    = c.rate;
      commit.rate = 1'b1;
    end
    if (c.phase_valid) begin
      cfg.phase_step = c.phase;
      commit.phase   = 1'b1;
    end
    if (c.pps_valid) begin
      cfg.pps_enable  = c.pps_enable;
      cfg.pps_instant = c.instant;
      cfg.pps_offset  = c.offset;
      cfg.pps_period  = c.period;
      commit.pps      = 1'b1;
    end
    model.commit(c);
    tick();
    commit = '0;
  endtask

  function automatic commit_t no_commit();
    commit_t c;
    c = '{default: 0};
    return c;
  endfunction

  task automatic set_rate(bit [31:0] rate);
    commit_t c = no_commit();
    c.rate_valid = 1;
    c.rate = rate;
    do_commit(c);
  endtask

  task automatic phase_step(time_bits_t step);
    commit_t c = no_commit();
    c.phase_valid = 1;
    c.phase = step;
    do_commit(c);
  endtask

  task automatic load_pps(bit enable, time_bits_t instant, bit [63:0] offset, bit [63:0] period);
    commit_t c = no_commit();
    c.pps_valid = 1;
    c.pps_enable = enable;
    c.instant = instant;
    c.offset = offset;
    c.period = period;
    do_commit(c);
  endtask

  function automatic time_bits_t samples(longint unsigned whole, bit [31:0] fraction = 0);
    return {whole, fraction};
  endfunction

  task automatic wait_edges(int unsigned n, int unsigned limit);
    int unsigned start = edges;
    int unsigned waited = 0;
    while (edges < start + n) begin
      tick();
      waited++;
      if (waited > limit) $fatal(1, "no PPS edge within %0d cycles", limit);
    end
  endtask

  task automatic set_pulse(bit [31:0] width);
    cfg.pps_pulse = width;
    model.pulse   = width;
  endtask

  // Band-1 indices above 2^32, with carries and borrows between the halves.
  task automatic epoch_schedules();
    // a positive offset carries into the upper half
    epoch_commit(1, 64'h0000_0002_ffff_ff00, 48_000, 32'h0000_1000);
    for (int i = 0; i < 4; i++) epoch_step();
    // a negative offset carries out of the lower half and leaves the upper half alone
    epoch_commit(1, 64'h0000_0005_8000_0000, 32'h1000_0000, -16);
    for (int i = 0; i < 12; i++) begin
      tick($urandom_range(0, 4));
      epoch_step();
    end
    // a negative offset borrows from the upper half
    epoch_commit(1, 64'h0000_0001_0000_0010, 32'h0000_0100, -32'sh0000_0100);
    for (int i = 0; i < 3; i++) epoch_step();
    // the most negative and most positive offsets, with a period that carries on every step
    epoch_commit(1, 64'h1234_5678_0000_0000, 32'hffff_ffff, 32'h8000_0000);
    for (int i = 0; i < 5; i++) epoch_step();
    epoch_commit(1, 64'h7fff_ffff_8000_0001, 32'hffff_ffff, 32'h7fff_ffff);
    for (int i = 0; i < 5; i++) epoch_step();
    // the 64-bit index wraps
    epoch_commit(1, 64'hffff_ffff_ffff_ff00, 32'h0000_0200, 32'h0000_0400);
    epoch_step();
    epoch_commit(1, 64'h0000_0000_0000_0010, 32'h0000_0020, -32'sh0000_0100);
    epoch_step();
    // random schedules, half of them with the lower half of the index near its top
    for (int k = 0; k < 200; k++) begin
      longint unsigned first;
      int offset;
      first = {$urandom, $urandom};
      if (k % 2 == 0) first[31:0] = 32'hffff_ffff - $urandom_range(0, 32'h0001_0000);
      offset = $urandom;
      epoch_commit(1, first, $urandom, offset);
      repeat ($urandom_range(0, 3)) epoch_step();
    end
    epoch_commit(0, 64'h0000_0003_0000_0000, 10, -1);
    tick(4);
  endtask

  initial begin
    time_bits_t now;
    time_bits_t second;
    bit [63:0] one_second;

    $urandom(7);
    cfg = '0;
    cfg.rate = TimeRateNominal;
    commit = '0;
    event_pins = '0;
    tick(3);
    rst_ni   = 1'b1;
    in_reset = 1'b0;

    // NOMINAL RATE, NO PPS
    tick(200);
    if (edges != 0) $fatal(1, "PPS fired while disabled");

    epoch_schedules();
    if (epochs_checked < 400) $fatal(1, "only %0d epoch cycles checked", epochs_checked);

    // PPS WITH A POSITIVE OFFSET AND A FRACTIONAL PERIOD
    set_pulse(5);
    now = model.predict(model.m + 10);
    load_pps(1, now + samples(100, 32'h1234_5678), 64'h0000_0003_4000_0000,
             64'h0000_0089_9999_9999);
    wait_edges(6, 20_000);

    // NEGATIVE OFFSET AND RATE STEERING
    now = model.predict(model.m + 10);
    load_pps(1, now + samples(150), -64'sh0000_0002_8000_0001, 64'h0000_007b_0000_0001);
    for (int i = 0; i < 40; i++) begin
      tick($urandom_range(20, 300));
      set_rate(32'h2000_0000 + $urandom_range(0, 32'h0040_0000) - 32'h0020_0000);
    end
    set_rate(32'h2000_0001);
    wait_edges(2, 20_000);
    set_rate(32'h7fff_ffff);
    wait_edges(3, 20_000);
    set_rate(32'h1000_0003);
    wait_edges(2, 40_000);
    set_rate(TimeRateNominal);

    // PHASE STEPS
    // a forward step that jumps over the next instant fires at once
    wait_edges(1, 20_000);
    tick(20);
    now = model.predict(model.m + 6);
    phase_step(model.target - now + samples(0, 32'h4000_0000));
    tick(8);
    // a jump over three instants fires three edges four cycles apart
    wait_edges(1, 20_000);
    tick(30);
    now = model.predict(model.m + 6);
    edges_in_step = edges;
    phase_step(model.target - now + {32'b0, model.period} * 2 + samples(1));
    tick(20);
    if (edges != edges_in_step + 3)
      $fatal(1, "jump over three instants gave %0d edges", edges - edges_in_step);
    // a backward step just after an edge never repeats it
    wait_edges(1, 20_000);
    tick(2);
    phase_step(-samples(20));
    tick(3);
    phase_step(-samples(0, 32'h0000_1000));
    // an instant in the past fires at once and saturates the error word
    tick(50);
    now = model.predict(model.m + 10);
    load_pps(1, now - samples(3), 64'h0, 64'h0000_0100_0000_0000);
    tick(20);
    if (late_edges == 0) $fatal(1, "no saturated residual seen");

    // STEERING ACROSS A SECOND BOUNDARY
    // The period is one second of band-0 samples. The time base is stepped to
    // just before the boundary, steered across it in rate and phase.
    one_second = {SamplesPerSecond[31:0], 32'h0};
    second = samples(SamplesPerSecond * 3);
    set_pulse(40);
    load_pps(1, second, 64'h0000_0000_0000_0000 - 64'h0000_0000_9000_0000, one_second);
    now = model.predict(model.m + 6);
    phase_step(second - now - samples(40));
    tick(40);
    set_rate(32'h2000_1234);
    tick(60);
    set_rate(32'h1fff_8000);
    wait_edges(1, 2_000);
    // backward step across the boundary just passed, no second edge
    tick(5);
    phase_step(-samples(10, 32'h8000_0000));
    tick(200);
    // forward step across the next boundary by a fraction of a sample
    now = model.predict(model.m + 6);
    phase_step(second + {32'b0, one_second} - now - samples(2));
    tick(10);
    now = model.predict(model.m + 6);
    phase_step(samples(3, 32'h0000_0100));
    wait_edges(1, 200);
    // rate change and phase step in one commit, landing on the boundary
    now = model.predict(model.m + 6);
    begin
      commit_t c;
      c = no_commit();
      c.rate_valid = 1;
      c.rate = 32'h2000_8000;
      c.phase_valid = 1;
      c.phase = second + 2 * {32'b0, one_second} - now - samples(30);
      do_commit(c);
    end
    tick(100);
    phase_step(model.target - model.predict(model.m + 6) - samples(1));
    wait_edges(1, 200);

    // RANDOM COMMITS
    set_pulse(3);
    now = model.predict(model.m + 10);
    load_pps(1, now + samples(20), 64'h0000_0000_0000_1000, 64'h0000_0010_4000_0000);
    for (int i = 0; i < 6000; i++) begin
      commit_t c;
      c = no_commit();
      tick($urandom_range(0, 30));
      case ($urandom_range(
          0, 15
      ))
        0, 1, 2: begin
          c.rate_valid = 1;
          c.rate = $urandom_range(32'h1000_0000, 32'h4000_0000);
        end
        3, 4: begin
          c.phase_valid = 1;
          c.phase = $urandom_range(0, 1) ? samples(0, $urandom) : -samples(0, $urandom);
        end
        5: begin
          c.phase_valid = 1;
          c.phase = $urandom_range(0, 1) ? samples($urandom_range(0, 60), $urandom) :
              -samples($urandom_range(0, 40), $urandom);
        end
        6, 7, 8, 9, 10: begin
          c.rate_valid = 1;
          c.rate = $urandom_range(32'h1f00_0000, 32'h2100_0000);
        end
        11: begin
          now = model.predict(model.m + 10);
          c.pps_valid = 1;
          c.pps_enable = $urandom_range(0, 7) != 0;
          c.instant = now + samples($urandom_range(0, 30), $urandom) - samples(2);
          c.offset = {$urandom_range(0, 1) ? 32'hffff_ffff : 32'h0, $urandom};
          c.period = {$urandom_range(8, 24), $urandom};
        end
        default: begin
          c.rate_valid = $urandom_range(0, 1);
          c.rate = $urandom_range(32'h1000_0000, 32'h2000_0000);
          c.phase_valid = 1;
          c.phase = samples(0, $urandom);
        end
      endcase
      do_commit(c);
      tick(2);
    end

    // RESET IN MID-RUN
    // The reset is asserted between clock edges, and a commit is written in
    // the first cycle after it ends.
    tick(7);
    #0.4 rst_ni = 1'b0;
    in_reset = 1'b1;
    tick(2);
    if (time_base !== '0 || pps !== 1'b0 || pps_edge !== 1'b0) $fatal(1, "outputs not reset");
    epoch_expect_valid = 0;
    checks++;
    model.reset();
    cfg = '0;
    cfg.rate = TimeRateNominal;
    set_pulse(2);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    load_pps(1, samples(30), 64'h0000_0001_0000_0000, 64'h0000_0008_0000_0000);
    wait_edges(4, 2_000);

    if (checks == 0 || edges < 40)
      $fatal(1, "too little checked: %0d checks, %0d edges", checks, edges);
    $display("time_pps: %0d checks, %0d PPS edges (%0d saturated), %0d cycles", checks, edges,
             late_edges, cycles);
    $display("PASS");
    $finish;
  end

endmodule
