// Time base, PPS instants and residuals, and event stamps against the time model. A commit
// strobe can only be placed within the cycles its register write was on the bus, so each commit
// takes the first cycle of that window with which every later observation agrees.

  typedef struct packed {
    longint      lo;
    longint      hi;
    bit          pps;
    bit          set_rate;
    int unsigned rate;
    bit          set_step;
    longint      step_whole;
    int unsigned step_frac;
    bit          enable;
    longint      instant_whole;
    int unsigned instant_frac;
    longint      offset;
    longint      period;
  } time_commit_t;

  typedef struct {
    longint      lo;
    longint      hi;
    longint      whole;
    int unsigned frac;
  } capture_t;

  typedef struct {
    longint      cycle;
    int unsigned error;
  } pps_edge_t;

  typedef struct {
    longint      cycle;  // j, the cycle whose edge the first synchronizer flop captures the level at
    int          pin;
    bit          level;
    int unsigned count;
    longint      whole;  // expected stamp, filled by the replay
    int unsigned frac;
  } event_t;

  localparam int unsigned PpsPulse = 2;
  localparam longint SecondSamples = 48_000_000;

  time_commit_t time_commits[$];
  capture_t captures[$];
  pps_edge_t pps_edges[$];
  event_t events[$];
  bit time_monitor_on;
  bit events_on;
  int unsigned event_count[4];
  longint last_capture_whole;

  // ==========================================================================
  // MONITORS
  // ==========================================================================
  logic pps_q;
  int unsigned pps_high;
  logic [31:0] pps_error_q;
  bit pps_primed;  // pps_q and pps_error_q hold a sampled value

  // The first sample only primes the monitor, since the held values start random.
  always @(negedge clk) begin
    if (time_monitor_on && rst_n) begin
      if (!pps_primed) begin
        pps_primed = 1'b1;
      end else if (pps && !pps_q) begin
        pps_edges.push_back('{cycle: run_cycle, error: pps_error});
        pps_high = 1;
      end else if (pps) begin
        pps_high++;
        check(pps_high <= PpsPulse, $sformatf("PPS high for %0d cycles", pps_high));
        check(pps_error == pps_error_q, "PPS error changed while the pulse was high");
      end else begin
        check(pps_q == 1'b0 || pps_high == PpsPulse, $sformatf("PPS pulse of %0d cycles", pps_high));
        check(pps_error == pps_error_q, "PPS error changed without an edge");
      end
      pps_q = pps;
      pps_error_q = pps_error;
    end
  end

  // Pins change at a falling edge, so the first synchronizer flop takes the level at the next
  // rising edge, which begins cycle j.
  task automatic event_driver();
    int unsigned edge_sel[4] = '{2, 0, 1, 0};
    bit enabled[4] = '{1, 1, 1, 0};
    while (events_on) begin
      int pin;
      bit level;
      bit seen;
      repeat (200 + next_random() % 700) @(posedge clk);
      @(negedge clk);
      pin = int'(next_random() % 4);
      level = !event_pins[pin];
      event_pins[pin] = level;
      seen = enabled[pin] && (edge_sel[pin] == 2 || (edge_sel[pin] == 0 && level) ||
                              (edge_sel[pin] == 1 && !level));
      if (seen) begin
        event_t e;
        event_count[pin]++;
        e.cycle = run_cycle + 1;
        e.pin = pin;
        e.level = level;
        e.count = event_count[pin];
        events.push_back(e);
      end
    end
  endtask

  // ==========================================================================
  // HOST SEQUENCES
  // ==========================================================================
  task automatic time_capture(output longint whole);
    capture_t c;
    logic [31:0] frac, lo, hi;
    c.lo = run_cycle;
    wr(RegTimeCapture, 32'h1);
    c.hi = run_cycle + 8;
    rd(RegTimeNowFrac, frac);
    rd(RegTimeNowLo, lo);
    rd(RegTimeNowHi, hi);
    c.whole = {hi, lo};
    c.frac = frac;
    captures.push_back(c);
    whole = c.whole;
    last_capture_whole = whole;
  endtask

  task automatic time_steer(bit set_rate, int unsigned rate, bit set_step, longint whole,
                            int unsigned frac);
    time_commit_t c = '0;
    if (set_rate) wr(RegTimeRate, rate);
    if (set_step) begin
      wr(RegTimeStepFrac, frac);
      wr(RegTimeStepLo, whole[31:0]);
      wr(RegTimeStepHi, whole[63:32]);
    end
    c.set_rate = set_rate;
    c.rate = rate;
    c.set_step = set_step;
    c.step_whole = whole;
    c.step_frac = frac;
    c.lo = run_cycle;
    wr(RegTimeCommit, {30'b0, set_step, set_rate});
    c.hi = run_cycle + 8;
    time_commits.push_back(c);
  endtask

  task automatic pps_set(bit enable, longint instant_whole, int unsigned instant_frac,
                         longint offset, longint period);
    time_commit_t c = '0;
    wr(RegPpsInstantFrac, instant_frac);
    wr(RegPpsInstantLo, instant_whole[31:0]);
    wr(RegPpsInstantHi, instant_whole[63:32]);
    wr(RegPpsOffsetLo, offset[31:0]);
    wr(RegPpsOffsetHi, offset[63:32]);
    wr(RegPpsPeriodLo, period[31:0]);
    wr(RegPpsPeriodHi, period[63:32]);
    wr(RegTimeCtrl, {31'b0, enable});
    c.pps = 1'b1;
    c.enable = enable;
    c.instant_whole = instant_whole;
    c.instant_frac = instant_frac;
    c.offset = offset;
    c.period = period;
    c.lo = run_cycle;
    wr(RegTimeCommit, 32'h4);
    c.hi = run_cycle + 8;
    time_commits.push_back(c);
  endtask

  task automatic wait_pps_edges(int unsigned count, longint limit = 400_000);
    longint start = run_cycle;
    while (pps_edges.size() < count) begin
      @(posedge clk);
      check(run_cycle - start < limit, $sformatf("no PPS edge %0d within %0d cycles", count, limit));
    end
  endtask

  // ==========================================================================
  // REPLAY
  // ==========================================================================
  function automatic void apply_time_commit(chandle h, time_commit_t c, longint w);
    if (c.pps)
      nen_model_time_pps_commit(h, w, int'(c.enable), c.instant_whole, int'(c.instant_frac),
                                c.offset, c.period);
    else
      nen_model_time_commit(h, w, int'(c.set_rate), int'(c.rate), int'(c.set_step), c.step_whole,
                            int'(c.step_frac));
  endfunction

  // Observations from cycle from (inclusive) to upto (exclusive) against the model h. With report
  // clear a disagreement only returns 0; with it set it fails the test and stamps the events.
  function automatic bit time_segment(chandle h, longint from, longint upto, bit report);
    int c = 0;
    int v = 0;
    forever begin
      while (c < captures.size() && (captures[c].lo < from || captures[c].lo >= upto)) c++;
      while (v < events.size() && (events[v].cycle < from || events[v].cycle >= upto)) v++;
      if (c >= captures.size() && v >= events.size()) break;
      if (v < events.size() && (c >= captures.size() || events[v].cycle < captures[c].lo)) begin
        nen_model_time_run(h, events[v].cycle);
        if (report) begin
          events[v].whole = nen_model_time_whole(h);
          events[v].frac  = 32'(nen_model_time_frac(h));
        end
        v++;
      end else begin
        chandle probe;
        bit found = 1'b0;
        nen_model_time_run(h, captures[c].lo);
        probe = nen_model_time_copy(h);
        for (longint m = captures[c].lo; m <= captures[c].hi && !found; m++) begin
          nen_model_time_run(probe, m);
          found = nen_model_time_whole(probe) == captures[c].whole &&
              nen_model_time_frac(probe) == int'(captures[c].frac);
        end
        nen_model_time_free(probe);
        if (!found) begin
          if (report)
            check(1'b0, $sformatf(
                  "time captured in cycles %0d to %0d reads %0d + %h, not on the model",
                  captures[c].lo, captures[c].hi, captures[c].whole, captures[c].frac));
          return 1'b0;
        end
        c++;
      end
    end
    nen_model_time_run(h, upto);
    foreach (pps_edges[i]) begin
      if (pps_edges[i].cycle >= from && pps_edges[i].cycle < upto) begin
        longint cycle, whole;
        int error, late, frac;
        bit have = nen_model_time_edge_pop(h, cycle, error, late, whole, frac) != 0;
        if (!have || cycle != pps_edges[i].cycle || error != int'(pps_edges[i].error)) begin
          if (report)
            check(1'b0, $sformatf(
                  "PPS edge in cycle %0d with error %h, model %s cycle %0d error %h",
                  pps_edges[i].cycle, pps_edges[i].error, have ? "edge in" : "no edge", cycle,
                  error));
          return 1'b0;
        end
      end
    end
    begin
      longint cycle, whole;
      int error, late, frac;
      if (nen_model_time_edge_pop(h, cycle, error, late, whole, frac) != 0) begin
        if (report) check(1'b0, $sformatf("model has a PPS edge in cycle %0d that did not fire", cycle));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Replay every observation on a model whose cycle 0 is run_cycle shift. Returns whether all of
  // them agree, and with report set fails the test at the first that does not.
  function automatic bit time_replay_shift(int shift, longint end_cycle, bit report,
                                           output chandle model);
    longint first = (time_commits.size() > 0) ? time_commits[0].lo : end_cycle;
    model = nen_model_time_new_shift(shift);
    if (!time_segment(model, 0, first, report)) return 1'b0;
    foreach (time_commits[i]) begin
      longint upto = (i + 1 < time_commits.size()) ? time_commits[i+1].lo : end_cycle;
      longint chosen = -1;
      for (longint w = time_commits[i].lo; w <= time_commits[i].hi && chosen < 0; w++) begin
        chandle trial = nen_model_time_copy(model);
        apply_time_commit(trial, time_commits[i], w);
        if (time_segment(trial, time_commits[i].lo, upto, 1'b0)) chosen = w;
        nen_model_time_free(trial);
      end
      if (chosen < 0) begin
        if (report)
          $display("commit %0d (%s) in cycles %0d to %0d agrees with no cycle; first cycle shown",
                   i, time_commits[i].pps ? "PPS" : "time", time_commits[i].lo,
                   time_commits[i].hi);
        chosen = time_commits[i].lo;
      end
      apply_time_commit(model, time_commits[i], chosen);
      if (!time_segment(model, time_commits[i].lo, upto, report)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The reset ends in the time step of a rising edge, so cycle 0 of the time chapter is that edge
  // or the next one. run_cycle races with the same release and may count that edge as cycle -1 or
  // 0, so cycle 0 is run_cycle -1, 0 or 1. The one on which the whole run agrees is taken, and the
  // run is then replayed on it with every disagreement failing the test.
  function automatic chandle time_replay(longint end_cycle);
    chandle model;
    int shift = 0;
    int candidates[3] = '{0, 1, -1};
    foreach (candidates[c]) begin
      bit agrees = time_replay_shift(candidates[c], end_cycle, 1'b0, model);
      nen_model_time_free(model);
      if (agrees) begin
        shift = candidates[c];
        break;
      end
    end
    $display("time base: cycle 0 is run cycle %0d", shift);
    void'(time_replay_shift(shift, end_cycle, 1'b1, model));
    return model;
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic run_time();
    logic [31:0] data;
    longint now;
    longint end_cycle;
    chandle model;
    int unsigned edges;

    watchdog_cycles = 3_000_000;
    core_up();
    time_monitor_on = 1'b1;
    ring_setup(1, 16);
    wr(RegIntEnable, 32'((1 << IntPps) | (1 << IntEvent)));
    wr(RegPpsPulse, PpsPulse);
    wr(RegEventCtrl, {16'b0, 2'd0, 2'd1, 2'd0, 2'd2, 4'b0, 4'b0111});
    events_on = 1'b1;
    fork
      event_driver();
    join_none

    // nominal rate, a positive offset and a fractional period
    time_capture(now);
    pps_set(1'b1, now + 4000, 32'h8000_0000, 64'sd37 * 64'sd4294967296 + 64'sd1073741824,
            64'sd1000 * 64'sd4294967296 + 64'sd305419896);
    wait_pps_edges(2);
    check(irq[0] == 1'b1, "time interrupt line low after a PPS edge");
    rd(RegIntStatus, data);
    check(data[IntPps] && data[IntEvent], $sformatf("time interrupts %h", data[2:0]));
    wr(RegIntStatus, 32'((1 << IntPps) | (1 << IntEvent)));

    // rate change before an instant, then a negative offset
    time_steer(1'b1, 32'h2000_0000 + 4321, 1'b0, 0, 0);
    time_capture(now);
    wait_pps_edges(4);
    time_capture(now);
    pps_set(1'b1, now + 1500, 32'h0123_4567, -(64'sd123 * 64'sd4294967296 + 64'sd2147483648),
            64'sd1000 * 64'sd4294967296 + 64'sd305419896);
    wait_pps_edges(5);

    // a forward step past two instants, then a backward step after an edge
    time_capture(now);
    time_steer(1'b0, 0, 1'b1, 2500, 32'h4ccc_cccc);
    time_capture(now);
    edges = pps_edges.size();
    wait_pps_edges(edges + 1);
    time_steer(1'b0, 0, 1'b1, -300, 32'h0);
    time_capture(now);
    edges = pps_edges.size();
    wait_pps_edges(edges + 1);

    // an instant that has already passed
    time_capture(now);
    pps_set(1'b1, now - 100, 32'h0, 64'sd5 * 64'sd4294967296,
            64'sd800 * 64'sd4294967296);
    edges = pps_edges.size();
    wait_pps_edges(edges + 2);

    // Across a one-second boundary: a step to 2,000 samples before the instant, a rate change
    // of +100 ppm on the way, and the edge.
    pps_set(1'b1, SecondSamples, 32'h0, -(64'sd1234 * 64'sd4294967296 + 64'sd2147483648),
            SecondSamples * 64'sd4294967296);
    time_capture(now);
    time_steer(1'b0, 0, 1'b1, SecondSamples - 1234 - 2000 - now, 32'h1357_9bdf);
    time_capture(now);
    check(now > SecondSamples - 4000 && now < SecondSamples - 3000, $sformatf(
          "time base at %0d after the step to the second", now));
    repeat (4000) @(posedge clk);
    time_steer(1'b1, 32'h2000_0000 + 53687, 1'b0, 0, 0);
    edges = pps_edges.size();
    wait_pps_edges(edges + 1);

    // Toward the next second: a forward step to 1,500 samples before it, then a backward step
    // of 200 samples before the instant, a rate change of -100 ppm, and the edge.
    time_capture(now);
    time_steer(1'b0, 0, 1'b1, 2 * SecondSamples - 1234 - 1500 - now, 32'h0);
    time_capture(now);
    repeat (3000) @(posedge clk);
    time_steer(1'b1, 32'h2000_0000 - 53687, 1'b1, -200, 32'h8000_0000);
    time_capture(now);
    edges = pps_edges.size();
    wait_pps_edges(edges + 1);
    repeat (200) @(posedge clk);

    // PPS off, then every register against the model
    pps_set(1'b0, 3 * SecondSamples, 32'h0, 64'sd0, SecondSamples * 64'sd4294967296);
    events_on = 1'b0;
    repeat (3000) @(posedge clk);
    end_cycle = run_cycle;
    time_monitor_on = 1'b0;
    model = time_replay(end_cycle);
    rd(RegPpsCount, data);
    check(longint'(data) == nen_model_time_pps(model, 0), $sformatf(
          "PPS count %0d, model %0d", data, nen_model_time_pps(model, 0)));
    check(pps_edges.size() == data, $sformatf("%0d PPS edges seen, count %0d", pps_edges.size(),
                                              data));
    rd(RegPpsError, data);
    check(longint'(data) == nen_model_time_pps(model, 1), $sformatf(
          "PPS error %h, model %h", data, nen_model_time_pps(model, 1)));
    rd(RegPpsStatus, data);
    check(longint'(data[0]) == nen_model_time_pps(model, 2), $sformatf(
          "PPS status %h, model late %0d", data, nen_model_time_pps(model, 2)));
    rd(RegPpsTimeFrac, data);
    check(longint'(data) == nen_model_time_pps(model, 4), "PPS time fraction");
    rd64(RegPpsTimeLo, now);
    check(now == nen_model_time_pps(model, 3), $sformatf(
          "PPS time %0d, model %0d", now, nen_model_time_pps(model, 3)));
    rd(RegPpsNextFrac, data);
    check(longint'(data) == nen_model_time_pps(model, 6), "next PPS instant fraction");
    rd64(RegPpsNextLo, now);
    check(now == nen_model_time_pps(model, 5), $sformatf(
          "next PPS instant %0d, model %0d", now, nen_model_time_pps(model, 5)));
    foreach (pps_edges[i])
      $display("PPS edge in cycle %0d, error %h", pps_edges[i].cycle, pps_edges[i].error);

    // event records in the measurement ring
    read_ring(1);
    rd(RegEventDropped, data);
    check(data == 0, $sformatf("%0d events dropped", data));
    check(event_records.size() == events.size(), $sformatf(
          "%0d event records, %0d events", event_records.size(), events.size()));
    foreach (events[i]) begin
      record_t r = event_records[i];
      record_t want = '0;
      want[0][7:0] = 8'h04;
      want[0][15:8] = 8'(events[i].pin);
      want[0][31:16] = r[0][31:16];
      want[0][32] = 1'b1;
      want[0][127:64] = events[i].whole;
      want[1][31:0] = events[i].frac;
      want[1][32] = events[i].level;
      want[1][95:64] = events[i].count;
      check(r == want, $sformatf(
            "event %0d (pin %0d in cycle %0d): record %h_%h, model %h_%h", i, events[i].pin,
            events[i].cycle, r[1], r[0], want[1], want[0]));
    end
    $display("%0d PPS edges, %0d captures, %0d commits and %0d event records against the model",
             pps_edges.size(), captures.size(), time_commits.size(), events.size());
  endtask
