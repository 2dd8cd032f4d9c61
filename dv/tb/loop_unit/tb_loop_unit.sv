// Unit testbench of the loop engine against the C reference model.
module tb_loop_unit;
  import nen_pkg::*;

  localparam int unsigned Channels = nen_channels(NEN_CFG_DEFAULT);
  localparam int unsigned TbHalfPeriod = 1;
  localparam longint unsigned TbWatchdogCycles = 400_000;
  localparam int unsigned InitCycles = 2 * Channels;
  localparam int unsigned LatencyMin = 59;
  localparam int unsigned LatencyMax = 74;
  localparam int unsigned BurstBound = 1210;
  localparam int unsigned ReadyLowBound = 64;
  localparam int unsigned FrameCycles = 16;
  localparam int unsigned IssueToOutput = 55;

  localparam int OutNone = 0;
  localparam int OutUpdate = 1;
  localparam int OutStale = 2;
  localparam int OutEither = 3;  // update or stale, a commit raced the dump

  `define NEN_TB_LOOP_DPI
  `include "nen_tb_base.svh"

  // ==========================================================================
  // DUT
  // ==========================================================================

  `include "nen_loop_dut.svh"

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================

  longint unsigned rng_state;

  `include "nen_tb_rand64.svh"

  function automatic real uniform();
    return real'(rand32()) / 4294967296.0;
  endfunction

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================

  typedef struct {
    int     kind;
    int     channel;
    int     generation;
    int     carr;
    longint code;
    longint accepted;
    bit     timed;       // accepted is the cycle of acceptance
  } outcome_t;

  outcome_t expected[$];
  longint unsigned last_event;
  int checks;
  int updates_seen;
  int stales_seen;
  int max_latency;
  int min_latency;
  int either_updates;
  int either_stales;
  int stale_timing_checks;

  // Frame cycle in which outputs leave, learnt from the first update after a reset. Every output,
  // update or drop, leaves 55 cycles after an issue, and issues fall in the first cycle of a frame.
  bit output_phase_known;
  int unsigned output_phase;
  longint unsigned unplaced_stales[$];

  function automatic void fail(string message);
    $fatal(1, "loop_unit: %s", message);
  endfunction

  // Outputs come in acceptance order, and a vector dump has none.
  /* verilator lint_off SYNCASYNCNET */  // the monitor ignores outputs during reset
  initial
    forever begin
      @(posedge clk);
      if (rst_n && (update_valid || stale_valid)) begin
        outcome_t e;
        int latency;
        while (expected.size() > 0 && expected[0].kind == OutNone) begin
          void'(expected.pop_front());
        end
        if (expected.size() == 0) begin
          fail($sformatf("output with nothing expected (channel %0d)", update.channel));
        end
        if (update_valid && stale_valid) begin
          fail($sformatf(
               "update of ch %0d and drop of ch %0d in one cycle", update.channel, stale_channel));
        end
        e = expected.pop_front();
        latency = int'(cycle + 1 - e.accepted);
        if (update_valid && !output_phase_known) begin
          output_phase_known = 1'b1;
          output_phase = int'((cycle + 1) % FrameCycles);
        end
        if (stale_valid) unplaced_stales.push_back(cycle + 1);
        if (update_valid && int'((cycle + 1) % FrameCycles) != output_phase) begin
          fail($sformatf(
               "update at frame cycle %0d, earlier outputs at %0d",
               (cycle + 1) % FrameCycles,
               output_phase
               ));
        end
        while (output_phase_known && unplaced_stales.size() > 0) begin
          longint unsigned at;
          at = unplaced_stales.pop_front();
          if (int'(at % FrameCycles) != output_phase) begin
            fail($sformatf(
                 "stale pulse at frame cycle %0d, updates at %0d (%0d cycles after an issue)",
                 at % FrameCycles,
                 output_phase,
                 IssueToOutput
                 ));
          end
          stale_timing_checks++;
        end
        if (stale_valid && e.timed && latency < int'(LatencyMin)) begin
          fail($sformatf(
               "stale pulse %0d cycles after acceptance, at least %0d", latency, LatencyMin));
        end
        if (latency > max_latency) max_latency = latency;
        if (latency < min_latency) min_latency = latency;
        last_event <= cycle + 1;
        if (e.kind == OutEither) begin
          if (update_valid) either_updates++;
          else either_stales++;
          e.kind = update_valid ? OutUpdate : OutStale;
        end
        if (update_valid) begin
          updates_seen++;
          if (e.kind != OutUpdate || int'(update.channel) != e.channel ||
            int'(update.generation) != e.generation || update.carr_correction != e.carr ||
            longint'(update.code_correction) != e.code) begin
            fail($sformatf(
                 "update ch %0d gen %0d carr %0d code %0d, expected kind %0d ch %0d gen %0d carr %0d code %0d",
                 update.channel,
                 update.generation,
                 update.carr_correction,
                 longint'(update.code_correction),
                 e.kind,
                 e.channel,
                 e.generation,
                 e.carr,
                 e.code
                 ));
          end
        end else begin
          stales_seen++;
          if (e.kind != OutStale || int'(stale_channel) != e.channel) begin
            fail($sformatf(
                 "stale ch %0d, expected kind %0d ch %0d", stale_channel, e.kind, e.channel));
          end
        end
        checks++;
      end
    end
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================

  typedef struct {
    int channel;
    int generation;
    int mode;
    int valid;
    int acc[6];  // early I, early Q, prompt I, prompt Q, late I, late Q
    bit skip_model;
    int gap;     // idle cycles before the item is offered
  } item_t;

  int generation[Channels];
  longint accepted_dumps;
  longint first_accept;

  function automatic dump_t to_dump(item_t item);
    dump_t d;
    d = '0;
    d.channel = channel_t'(item.channel);
    d.generation = channel_gen_t'(item.generation);
    d.mode = chan_mode_e'(item.mode);
    d.flags.valid = item.valid[0];
    d.index = {32'(rand32()), 32'(rand32())};
    d.dump_count = rand32();
    d.acc[TapEarly].i = item.acc[0];
    d.acc[TapEarly].q = item.acc[1];
    d.acc[TapPrompt].i = item.acc[2];
    d.acc[TapPrompt].q = item.acc[3];
    d.acc[TapLate].i = item.acc[4];
    d.acc[TapLate].q = item.acc[5];
    d.acc[TapVeryEarly].i = rand32();
    d.acc[TapVeryLate].q = rand32();
    d.acc[TapNoise].i = rand32();
    return d;
  endfunction

  function automatic void model_dump(item_t item, longint accepted_at, bit timed = 1'b1);
    outcome_t e;
    int carr;
    longint code;
    e.kind = loop_dpi_process(item.channel, item.generation, item.mode, item.valid, item.acc, carr,
                              code);
    e.channel = item.channel;
    e.generation = item.generation & 32'hff;
    e.carr = carr;
    e.code = code;
    e.accepted = accepted_at;
    e.timed = timed;
    expected.push_back(e);
  endfunction

  // Items are offered one per cycle, and the model sees each in the cycle it is accepted.
  task automatic stream(input item_t items[$], input bit check_ready_high);
    int i;
    int low_run;
    i = 0;
    low_run = 0;
    @(negedge clk);
    if (items.size() > 0) dump = to_dump(items[0]);
    while (i < items.size()) begin
      dump_valid = 1'b1;
      if (dump_ready) begin
        if (!items[i].skip_model) begin
          model_dump(items[i], longint'(cycle + 1));
        end
        accepted_dumps++;
        if (i == 0) first_accept = longint'(cycle + 1);
        i++;
        low_run = 0;
        if (i < items.size()) begin
          @(negedge clk);
          if (items[i].gap > 0) begin
            dump_valid = 1'b0;
            repeat (items[i].gap) @(negedge clk);
          end
          dump = to_dump(items[i]);
          continue;
        end
      end else begin
        low_run++;
        if (check_ready_high) fail("dump_ready low during a burst of at most 72 dumps");
        if (low_run > ReadyLowBound) fail("dump_ready low longer than the stated bound");
      end
      @(negedge clk);
    end
    dump_valid = 1'b0;
  endtask

  task automatic send(input item_t item);
    item_t items[$];
    items.push_back(item);
    stream(items, 1'b0);
  endtask

  task automatic send_commit(input int channel, input int new_generation, input bit model);
    int waited;
    waited = 0;
    @(negedge clk);
    commit_valid = 1'b1;
    commit.channel = channel_t'(channel);
    commit.generation = channel_gen_t'(new_generation);
    while (!commit_ready) begin
      @(negedge clk);
      waited++;
      if (waited > 16) fail("commit_ready low too long");
    end
    if (model) loop_dpi_commit(channel, new_generation & 32'hff);
    generation[channel] = new_generation & 32'hff;
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  task automatic send_coef(input int channel, input int values[17]);
    int waited;
    waited = 0;
    @(negedge clk);
    coef_valid = 1'b1;
    coef.channel = channel_t'(channel);
    coef.coef = loop_coef(values);
    while (!coef_ready) begin
      @(negedge clk);
      waited++;
      if (waited > 16) fail("coef_ready low too long");
    end
    loop_dpi_coef(channel, values);
    @(negedge clk);
    coef_valid = 1'b0;
  endtask

  // Waits until every expected output has come out and nothing else follows.
  task automatic drain();
    int waited;
    waited = 0;
    while (!only_none()) begin
      @(negedge clk);
      waited++;
      if (waited > 4000) fail("outputs missing after drain");
    end
    repeat (100) @(negedge clk);
    if (!only_none()) fail("outputs missing after drain");
    expected.delete();
  endtask

  function automatic bit only_none();
    foreach (expected[i]) begin
      if (expected[i].kind != OutNone) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // COEFFICIENTS AND DUMPS
  // ==========================================================================

  // 15 Hz third-order PLL, 5 Hz FLL assist, 1 Hz second-order DLL, L1 aid, at 10 ms
  function automatic void realistic_coef(output int values[17], input bit fll);
    values = '{
        0,
        25733,
        29,
        21931,
        22,
        18484,
        16,
        fll ? 28000 : 0,
        27,
        fll ? 20000 : 0,
        19,
        24547,
        28,
        20000,
        22,
        21790,
        23
    };
    values[0] = int'(below(2));
  endfunction

  function automatic void random_coef(output int values[17]);
    values[0] = int'(below(2));
    for (int g = 0; g < 8; g++) begin
      values[1+2*g] = int'($signed(16'(rand32())));
      values[2+2*g] = int'(below(64));
    end
  endfunction

  function automatic int clamp32(real value);
    if (value > 2147483647.0) return 32'h7fffffff;
    if (value < -2147483648.0) return 32'h80000000;
    return int'(value);
  endfunction

  function automatic real triangle(real offset);
    real a;
    a = (offset < 0.0) ? -offset : offset;
    return (a < 1.0) ? 1.0 - a : 0.0;
  endfunction

  // Correlator-like values: a signal at a phase and code offset plus uniform noise.
  function automatic void signal_acc(output int acc[6], input real amplitude, input real noise);
    real phase;
    real tau;
    real tap[3];
    phase = 6.283185307179586 * uniform();
    tau = uniform() - 0.5;
    tap[0] = triangle(tau - 0.5);
    tap[1] = triangle(tau);
    tap[2] = triangle(tau + 0.5);
    for (int t = 0; t < 3; t++) begin
      acc[2*t]   = clamp32(amplitude * tap[t] * $cos(phase) + noise * (uniform() - 0.5));
      acc[2*t+1] = clamp32(amplitude * tap[t] * $sin(phase) + noise * (uniform() - 0.5));
    end
  endfunction

  function automatic void random_acc(output int acc[6]);
    int unsigned kind;
    kind = below(4);
    for (int j = 0; j < 6; j++) begin
      case (kind)
        0: acc[j] = int'(rand32()) >>> below(32);
        1: acc[j] = int'(below(7)) - 3;
        default: acc[j] = 0;
      endcase
    end
    if (kind >= 2) begin
      signal_acc(acc, 2.0 ** (real'(below(21)) + 8.0), (kind == 2) ? 2000.0 : 0.0);
    end
  endfunction

  function automatic item_t make_item(int channel, int mode, int valid);
    item_t item;
    item.channel = channel;
    item.generation = generation[channel];
    item.mode = mode;
    item.valid = valid;
    item.skip_model = 1'b0;
    item.gap = 0;
    random_acc(item.acc);
    return item;
  endfunction

  function automatic int random_mode();
    int unsigned r;
    r = below(20);
    if (r < 14) return int'(ModeScalar);
    if (r < 17) return int'(ModeHybrid);
    if (r < 19) return int'(ModeVector);
    return 3;
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================

  task automatic setup_channels();
    int values[17];
    for (int ch = 0; ch < Channels; ch++) begin
      if (ch < Channels / 2) realistic_coef(values, ch % 3 == 0);
      else random_coef(values);
      send_coef(ch, values);
      send_commit(ch, generation[ch] + 1, 1'b1);
    end
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    dump_valid = 1'b0;
    commit_valid = 1'b0;
    coef_valid = 1'b0;
    expected.delete();
    unplaced_stales.delete();
    output_phase_known = 1'b0;
    loop_dpi_reset();
    foreach (generation[ch]) generation[ch] = 0;
    repeat (cycles) @(negedge clk);
  endtask

  // Dump and commit offered in the first cycle after reset wait for the state clearing.
  task automatic test_after_reset();
    item_t item;
    int ready_wait;
    rst_n = 1'b1;
    item = make_item(3, int'(ModeScalar), 1);
    dump_valid = 1'b1;
    dump = to_dump(item);
    commit_valid = 1'b1;
    commit.channel = 7'd9;
    commit.generation = 8'd4;
    ready_wait = 0;
    while (!dump_ready) begin
      if (commit_ready || coef_ready) fail("ready during state clearing");
      @(negedge clk);
      ready_wait++;
      if (ready_wait > InitCycles + 4) fail("ready never rose after reset");
    end
    if (ready_wait < InitCycles - 1)
      fail($sformatf("ready after %0d cycles of clearing", ready_wait));
    model_dump(item, longint'(cycle + 1));
    loop_dpi_commit(9, 4);
    generation[9] = 4;
    @(negedge clk);
    dump_valid   = 1'b0;
    commit_valid = 1'b0;
    drain();
    checks++;
  endtask

  // Boundary values of the normalization, CORDIC quadrants and the zero divisor.
  task automatic test_directed();
    item_t item;
    int ch;
    int corner[6][6];
    corner[0] = '{0, 0, 0, 0, 0, 0};
    corner[1] = '{
        32'h80000000,
        32'h80000000,
        32'h80000000,
        32'h80000000,
        32'h80000000,
        32'h80000000
    };
    corner[2] = '{
        32'h7fffffff,
        32'h80000000,
        32'h7fffffff,
        32'h80000000,
        32'h7fffffff,
        32'h80000000
    };
    corner[3] = '{0, 0, 1, 0, 0, 0};
    corner[4] = '{-1, -1, -1, -1, -1, -1};
    corner[5] = '{0, 0, 123456, -654321, 0, 0};
    for (int c = 0; c < 6; c++) begin
      for (int mode = 0; mode < 3; mode++) begin
        ch = (c * 3 + mode) % Channels;
        item = make_item(ch, mode, 1);
        item.acc = corner[c];
        send(item);
        item.acc = corner[(c+1)%6];
        send(item);
      end
    end
    drain();

    // prompts on the axes and in every quadrant after a reference prompt
    for (int q = 0; q < 9; q++) begin
      int values[17];
      int px;
      int py;
      ch = 40 + q;
      random_coef(values);
      values[0] = q % 2;
      send_coef(ch, values);
      item = make_item(ch, int'(ModeScalar), 1);
      item.acc = '{1000, 0, 50000, 0, 1000, 0};
      send(item);
      px = (q % 3 - 1) * 70000;
      py = (q / 3 - 1) * 70000;
      item.acc = '{0, 0, px, py, 0, 0};
      send(item);
      item.acc = '{-5, 7, -px, py, 3, -9};
      send(item);
    end
    drain();

    // invalid dumps coast and clear the previous prompt
    for (int k = 0; k < 6; k++) begin
      item = make_item(50, int'(ModeScalar), (k % 3 == 1) ? 0 : 1);
      send(item);
    end
    drain();
  endtask

  task automatic test_latency();
    item_t item;
    min_latency = 1 << 30;
    max_latency = 0;
    for (int k = 0; k < 16; k++) begin
      item = make_item(k, int'(ModeScalar), 1);
      send(item);
      drain();
      repeat (k) @(negedge clk);
    end
    if (min_latency < int'(LatencyMin) || max_latency > int'(LatencyMax)) begin
      fail($sformatf(
           "idle latency %0d to %0d, specified %0d to %0d",
           min_latency,
           max_latency,
           LatencyMin,
           LatencyMax
           ));
    end
    $display("loop_unit: idle latency from acceptance to update %0d to %0d cycles", min_latency,
             max_latency);
    checks++;
  endtask

  // Every mode switch, including vector dumps back to back on one channel.
  task automatic test_modes();
    item_t items[$];
    int sequence_modes[14] = '{0, 0, 1, 1, 0, 2, 2, 0, 2, 1, 2, 3, 0, 0};
    for (int ch = 60; ch < 64; ch++) begin
      foreach (sequence_modes[k]) begin
        items.push_back(make_item(ch, sequence_modes[k], 1));
      end
    end
    stream(items, 1'b0);
    drain();
  endtask

  task automatic test_stale();
    item_t item;
    item_t second;
    int ch;

    // commit stales_before the dump arrives
    ch = 20;
    send_commit(ch, generation[ch] + 1, 1'b1);
    item = make_item(ch, int'(ModeScalar), 1);
    item.generation = generation[ch] - 1;
    min_latency = 1 << 30;
    max_latency = 0;
    send(item);
    drain();
    if (stales_seen == 0) fail("no stale output for a dump of an old generation");
    if (min_latency < int'(LatencyMin) || max_latency > int'(LatencyMax)) begin
      fail($sformatf(
           "idle stale pulse %0d to %0d cycles after acceptance, specified %0d to %0d",
           min_latency,
           max_latency,
           LatencyMin,
           LatencyMax
           ));
    end

    // stale dumps on every channel, back to back and with gaps, one pulse each
    for (int round = 0; round < 2; round++) begin
      item_t items[$];
      int stales_before;
      stales_before = stales_seen;
      for (int c = 0; c < Channels; c++) begin
        item = make_item(c, int'(ModeScalar), 1);
        if (c % 3 != round) item.generation = generation[c] + 1 + c % 5;
        if (round == 1) item.gap = c % 4;
        items.push_back(item);
      end
      stream(items, 1'b0);
      drain();
      if (stales_seen - stales_before != Channels - (Channels + 2 - round) / 3) begin
        fail($sformatf(
             "%0d stale pulses for %0d stale dumps",
             stales_seen - stales_before,
             Channels - (Channels + 2 - round) / 3
             ));
      end
    end

    // commit while the dump is in flight, then the new track's first dump
    for (int k = 0; k < 4; k++) begin
      int stales_before;
      stales_before = stales_seen;
      ch = 21 + k;
      item = make_item(ch, (k == 3) ? int'(ModeHybrid) : int'(ModeScalar), 1);
      item.skip_model = 1'b1;
      send(item);
      repeat (k * 8) @(negedge clk);
      send_commit(ch, generation[ch] + 1, 1'b1);
      model_dump(item, longint'(cycle), 1'b0);
      if (k >= 2) begin
        second = make_item(ch, int'(ModeScalar), 1);
        send(second);
      end
      drain();
      if (stales_seen != stales_before + 1) fail("dump in flight over a commit was not dropped");
    end

    // a commit after the write-back leaves the update alone
    ch   = 26;
    item = make_item(ch, int'(ModeScalar), 1);
    send(item);
    drain();
    send_commit(ch, generation[ch] + 1, 1'b1);
    item = make_item(ch, int'(ModeScalar), 1);
    send(item);
    drain();
  endtask

  // A commit at every distance behind a dump. Before the generation check it drops the dump, after the
  // write-back it leaves the update, and either way the next dump starts from the committed state.
  task automatic test_commit_sweep();
    item_t item;
    either_updates = 0;
    either_stales  = 0;
    for (int delay = 0; delay < 96; delay++) begin
      int ch;
      ch = delay % Channels;
      item = make_item(ch, int'(ModeScalar), 1);
      item.skip_model = 1'b1;
      send(item);
      model_dump(item, longint'(cycle), 1'b0);
      if (expected[$].kind == OutUpdate) expected[$].kind = OutEither;
      repeat (delay) @(negedge clk);
      send_commit(ch, generation[ch] + 1, 1'b1);
      send(make_item(ch, int'(ModeScalar), 1));
      drain();
      repeat (delay % 5) @(negedge clk);
    end
    if (either_updates == 0 || either_stales == 0) begin
      fail($sformatf("commit sweep saw %0d updates and %0d drops", either_updates, either_stales));
    end
    $display("loop_unit: commit behind a dump, %0d drops then %0d updates over the sweep",
             either_stales, either_updates);
    checks++;
  endtask

  // A coefficient write followed at once by a dump of its channel applies to that dump.
  task automatic test_coef_then_dump();
    int values[17];
    for (int k = 0; k < 32; k++) begin
      int ch;
      ch = 30 + k % 8;
      random_coef(values);
      send_coef(ch, values);
      send(make_item(ch, int'(ModeScalar), 1));
      repeat (16 + k) @(negedge clk);
    end
    drain();
  endtask

  task automatic test_burst_72();
    item_t  items [$];
    longint first;
    for (int ch = 0; ch < Channels; ch++) begin
      items.push_back(make_item(ch, int'(ModeScalar), 1));
    end
    stream(items, 1'b1);
    first = first_accept;
    drain();
    if (last_event - first > longint'(BurstBound)) begin
      fail($sformatf("72 dumps took %0d cycles, bound %0d", last_event - first, BurstBound));
    end
    $display("loop_unit: 72 dumps back to back, last update %0d cycles after the first acceptance",
             last_event - first);
    checks++;
  endtask

  // More dumps than the queue holds, with repeated channels, so that ready drops and issue waits.
  task automatic test_overfill();
    item_t items[$];
    int low_seen;
    for (int k = 0; k < 200; k++) begin
      int ch;
      ch = (k % 5 == 0) ? int'(below(4)) : int'(below(Channels));
      items.push_back(make_item(ch, (below(4) == 0) ? int'(ModeVector) : int'(ModeScalar), 1));
    end
    low_seen = 0;
    fork
      stream(items, 1'b0);
      begin
        repeat (300) begin
          @(negedge clk);
          if (!dump_ready) low_seen++;
        end
      end
    join
    drain();
    if (low_seen == 0) fail("dump_ready never fell with 200 dumps offered back to back");
    $display("loop_unit: 200 dumps offered back to back, ready low in %0d cycles", low_seen);
    checks++;
  endtask

  // A third dump at every distance behind two, so that a push meets every queue read state.
  task automatic test_queue_timing();
    item_t items[$];
    for (int d = 0; d < 48; d++) begin
      items.delete();
      for (int k = 0; k < 3; k++) begin
        items.push_back(make_item(int'(below(Channels)), int'(ModeScalar), 1));
      end
      items[2].gap = d;
      stream(items, 1'b0);
      drain();
      repeat (d % 7) @(negedge clk);
    end
  endtask

  task automatic test_random(input int count);
    item_t items[$];
    for (int round = 0; round < count / 50; round++) begin
      items.delete();
      for (int k = 0; k < 50; k++) begin
        item_t item;
        int ch;
        ch   = int'(below(Channels));
        item = make_item(ch, random_mode(), (below(16) == 0) ? 0 : 1);
        if (below(40) == 0) item.generation = generation[ch] + 1 + int'(below(3));
        if (round % 2 == 1) item.gap = int'(below(33));
        items.push_back(item);
      end
      stream(items, 1'b0);
      if (round % 4 == 3) begin
        int values[17];
        drain();
        for (int k = 0; k < 3; k++) begin
          int ch;
          ch = int'(below(Channels));
          random_coef(values);
          send_coef(ch, values);
          send_commit(ch, generation[ch] + 1, 1'b1);
        end
      end
    end
    drain();
  endtask

  task automatic test_reset_under_traffic();
    item_t items[$];
    for (int k = 0; k < 40; k++) begin
      items.push_back(make_item(int'(below(Channels)), int'(ModeScalar), 1));
    end
    fork
      stream(items, 1'b0);
      begin
        repeat (25) @(negedge clk);
      end
    join_any
    disable fork;
    reset_dut(3);
    test_after_reset();
    setup_channels();
    items.delete();
    for (int k = 0; k < 100; k++) begin
      items.push_back(make_item(int'(below(Channels)), random_mode(), 1));
    end
    stream(items, 1'b0);
    drain();
  endtask

  initial begin
    rng_state = 64'h9E3779B97F4A7C15;
    last_event = 0;
    checks = 0;
    updates_seen = 0;
    stales_seen = 0;
    accepted_dumps = 0;
    stale_timing_checks = 0;
    output_phase_known = 1'b0;
    hold_in_reset();
    foreach (generation[ch]) generation[ch] = 0;
    loop_dpi_reset();
    repeat (4) @(negedge clk);

    test_after_reset();
    setup_channels();
    test_directed();
    test_latency();
    test_modes();
    test_stale();
    test_commit_sweep();
    test_coef_then_dump();
    test_burst_72();
    test_overfill();
    test_queue_timing();
    test_random(12000);
    test_reset_under_traffic();

    if (loop_dpi_range_errors() != 0) fail("CORDIC values left 24 bits in the model");
    if (checks == 0 || updates_seen == 0 || stales_seen == 0) fail("no checks ran");
    if (stale_timing_checks != stales_seen || unplaced_stales.size() != 0) begin
      fail($sformatf("%0d of %0d stale pulses timed", stale_timing_checks, stales_seen));
    end
    $display("loop_unit: %0d dumps accepted, %0d updates and %0d stale drops checked",
             accepted_dumps, updates_seen, stales_seen);
    $display("PASS");
    $finish;
  end

endmodule
