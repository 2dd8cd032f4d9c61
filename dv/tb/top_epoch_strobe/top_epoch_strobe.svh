  // ENTRY TIMES OF AN OPEN EPOCH ACROSS THE COMMIT OF A NEW SCHEDULE
  if (1) begin : g_epoch_strobe
    import nen_model_epoch_dpi::*;
    import nen_top_commit_pkg::*;

    localparam int Rounds = 5;
    localparam longint StartBlock = 4;
    localparam longint RoundsFromBlock = 10;
    localparam int unsigned FirstSpread = 40;  // A within the first samples of its block
    localparam int unsigned PassedMin = 20;  // band 0 past A when B is committed
    localparam int unsigned PassedMax = 120;
    localparam int unsigned AheadMin = 60;  // B ahead of band 0 at its commit
    localparam int unsigned AheadMax = 250;
    localparam int OffsetMax = 30;
    localparam int unsigned LongPeriod = 32'h0100_0000;
    localparam longint BlocksToDisable = 3;
    localparam int QuietCycles = 3000;
    localparam int RingLog2 = 18;  // 4,095 records, read every round
    localparam int unsigned SetRecords = 1 + Channels;
    localparam longint unsigned RateStep = 64'd1 << 29;  // time base per core cycle at reset
    localparam longint EntryLatencyMax = 400;  // capture edge to the front end's output
    localparam int ShowLimit = 40;

    `include "top_host.svh"

    // ==========================================================================
    // TRACKS
    // ==========================================================================
    typedef struct {
      int           channel;
      int           band;
      chan_cfg_t    cfg;
      int           generation;
      chandle       model;
      epoch_latch_t latch[longint];  // model latch by epoch sample
      int           latch_mode[longint];
      int           latch_gen[longint];
    } strobe_track_t;

    strobe_track_t tracks[$];
    int strobe_track_of[int];
    int named_channels[4] = '{0, 13, 36, 49};  // two lanes of each band at the default size

    task automatic start_strobe_track(int channel);
      strobe_track_t t;
      t.channel = channel;
      t.band = channel / BandChannels;
      t.cfg = random_vector_cfg(StartBlock);
      stage_channel(t.cfg);
      commit_channel(channel, CommitStart, t.generation);
      t.model = nen_model_chan_new(channel);
      check(model_chan_start(t.model, t.cfg) == 0, "model start");
      nen_model_chan_set_generation(t.model, t.generation);
      strobe_track_of[channel] = tracks.size();
      tracks.push_back(t);
    endtask

    // Model latches of track k at the given samples, one epoch at a time in ascending order.
    function automatic void model_latches(int k, longint samples[$]);
      samples.sort();
      foreach (samples[j]) begin
        longint index = samples[j];
        dump_t d;
        epoch_latch_t l;
        int r;
        bit found = 1'b0;
        if (tracks[k].latch.exists(index)) continue;
        check(nen_model_chan_epoch(tracks[k].model, index, 0) == 0, "model epoch");
        r = nen_model_chan_run(tracks[k].model, ring_model[tracks[k].band], index + 1);
        check(r >= 0 && r != RunWait, $sformatf("channel %0d: model run gave %0d", tracks[k].channel, r));
        while (model_dump_pop(tracks[k].model, d)) begin
        end
        while (model_latch_pop(tracks[k].model, l)) begin
          if (longint'(l.index) == index) found = 1'b1;
          tracks[k].latch[longint'(l.index)] = l;
        end
        check(found, $sformatf("channel %0d: no model latch at %0d", tracks[k].channel, index));
        tracks[k].latch_mode[index] = int'(nen_model_state_field(tracks[k].model, StateMode));
        tracks[k].latch_gen[index] = int'(nen_model_state_field(tracks[k].model, StateGeneration));
      end
    endfunction

    // ==========================================================================
    // TIME
    // ==========================================================================
    // Core cycle of the sample clock edge that captured each index, by index.
    longint captured[Bands][$];

    for (genvar b = 0; b < Bands; b++) begin : g_capture
      initial begin
        wait (scenario == ScenarioEpochStrobe);
        forever begin
          longint index;
          @(posedge sample_clk[b]);
          // the driver advances its index at this edge, so the sample captured here is one behind
          #1ps;
          index = ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
          if (index == captured[b].size()) captured[b].push_back(longint'(cycle));
        end
      end
    end

    longint capture_cycle;  // cycle a of the TIME_CAPTURE write
    logic [95:0] capture_time;  // TB(a + 3)

    // TIME_CAPTURE latches TB(a + 3), with a from the acceptance monitor of g_iface_time. No rate or
    // phase is committed in this scenario, so the time base then grows by the reset rate in every cycle.
    task automatic take_reference();
      logic [31:0] frac;
      logic [31:0] lo;
      logic [31:0] hi;
      int unsigned count_before = g_iface_time.accepts;
      u_host.delay_max = 0;
      wr(RegTimeCapture, 32'h1);
      u_host.delay_max = 3;
      check(g_iface_time.accepts == count_before + 1 && g_iface_time.accept_addr == RegTimeCapture,
            "TIME_CAPTURE acceptance not seen");
      capture_cycle = longint'(g_iface_time.accept_cycle);
      rd(RegTimeNowFrac, frac);
      rd(RegTimeNowLo, lo);
      rd(RegTimeNowHi, hi);
      capture_time = {hi, lo, frac};
    endtask

    function automatic logic [95:0] time_base(longint m);
      return capture_time + 96'(m - capture_cycle - 3) * 96'(RateStep);
    endfunction

    // cycle m of a time base value TB(m)
    function automatic longint time_cycle(logic [95:0] value);
      return capture_cycle + 3 + longint'((value - capture_time) >> 29);
    endfunction

    // cycle in which band b's front end presented index, or -1
    function automatic longint presented(int b, longint index);
      if (!nen_top_entry_pkg::presented(b, index)) return -1;
      return cycle_of(nen_top_entry_pkg::presented_ps(b, index));
    endfunction

    // ==========================================================================
    // SCHEDULES
    // ==========================================================================
    typedef struct {
      bit          enabled;
      longint      first;
      int unsigned period;
      longint      offset;
      int          round;
      bit          second;  // B, committed while A's epoch 0 is open
    } schedule_t;

    schedule_t schedules[int];  // by epoch commits up to and including its own
    int unsigned commits;

    task automatic commit_schedule(bit enable, longint first, int unsigned period, longint offset,
                                   int round, bit second);
      schedule_t s;
      wr(RegEpochFirstLo, first[31:0]);
      wr(RegEpochFirstHi, first[63:32]);
      wr(RegEpochPeriod, period);
      wr(RegEpochBand1Offset, offset[31:0]);
      wr(RegTimeCtrl, enable ? 32'h2 : 32'h0);
      wr(RegTimeCommit, 32'h8);
      commits++;
      check(commit_ps.size() == commits, $sformatf(
            "%0d epoch commits written, %0d seen at the time base", commits, commit_ps.size()));
      s.enabled = enable;
      s.first = first;
      s.period = period;
      s.offset = offset;
      s.round = round;
      s.second = second;
      schedules[int'(commits)] = s;
    endtask

    function automatic longint commit_cycle(int schedule);
      return cycle_of(commit_ps[schedule-1]);
    endfunction

    // The commit of a schedule arms the watches with its epoch 0 in the cycle that epoch is presented
    // (commit + 2), a watch reports its index in the cycle after the front end presents it, and the
    // next commit disarms it. A sample presented in the cycle before the next commit gives a strobe
    // in that commit's cycle, and a measured or unmeasured time are both taken there. Returns 0 for
    // unmeasured, 1 for measured and 2 for either, with the cycle p of the epoch's sample.
    function automatic int entry_expected(int b, shown_epoch_t e, output longint p);
      schedule_t plan = schedules[e.schedule];
      longint armed = commit_cycle(e.schedule) + 2;
      longint ends = (e.schedule < commit_ps.size()) ? commit_cycle(e.schedule + 1) : 64'h7fff_ffff_ffff_ffff;
      longint previous = armed;
      p = -1;
      if (e.number > 0 && plan.period == 0) return 0;
      for (longint k = 0; k <= e.number; k++) begin
        longint index = plan.first + longint'(b) * plan.offset + k * longint'(plan.period);
        p = presented(b, index);
        if (p < 0 || p <= previous - 1 || p >= ends) return 0;
        previous = p + 1;
      end
      if (p <= armed + 1 || p == ends - 1) return 2;
      return 1;
    endfunction

    function automatic string next_commit_text(int schedule);
      if (schedule >= commit_ps.size()) return "";
      return $sformatf(", the next commit in cycle %0d", commit_cycle(schedule + 1));
    endfunction

    // the epoch 0 of another schedule whose sample band b presented in cycle m
    function automatic string whose_entry(int b, longint m);
      foreach (schedules[s]) begin
        longint index = schedules[s].first + longint'(b) * schedules[s].offset;
        if (schedules[s].enabled && presented(b, index) == m)
          return $sformatf("the entry of schedule %0d epoch 0 at %0d (%s of round %0d)", s, index,
                           schedules[s].second ? "B" : "A", schedules[s].round);
      end
      return "no epoch-0 entry of any schedule";
    endfunction

    // ==========================================================================
    // MEASUREMENT RING
    // ==========================================================================
    record_t ring_records[$];
    logic [31:0] completed;
    logic [31:0] dropped;

    task automatic read_measurement();
      logic [31:0] wr_ptr;
      longint size = longint'(1) << RingLog2;
      rd(ring_reg(1, RegRingWrPtr), wr_ptr);
      while (ring_rd[1] != longint'(wr_ptr)) begin
        record_t rec;
        for (int beat = 0; beat < RecordBeats; beat++)
        rec[beat] = u_mem.read_beat(RingBase[1] + ring_rd[1] + 16 * beat);
        check(rec[0][31:16] == 16'(ring_seq[1]), $sformatf(
              "measurement ring record at %0d has sequence %0d, expected %0d", ring_rd[1], rec[0][31:16],
              16'(ring_seq[1])));
        ring_seq[1]++;
        ring_records.push_back(rec);
        ring_rd[1] = (ring_rd[1] + 64) % size;
      end
      wr(ring_reg(1, RegRingRdPtr), 32'(ring_rd[1]));
      rd(TrackBlock + RegTrackEpochCompleted, completed);
      rd(TrackBlock + RegTrackEpochDropped, dropped);
    endtask

    // ==========================================================================
    // RECORD SETS
    // ==========================================================================
    int matched[$];  // presented epoch of each set in the ring
    int set_of[int];  // set of each presented epoch written
    int unsigned record_errors;
    int unsigned dropped_first;
    int unsigned measured_count[2];
    int unsigned unmeasured_count[2];
    int unsigned either_count;
    int unsigned first_sets;
    int unsigned exposures[Bands];
    int unsigned present_latches;

    function automatic bit same_epoch(shown_epoch_t e, record_t head);
      return head[2][127:96] == 32'(e.number) && head[0][127:64] == 64'(e.index[0]) &&
          head[1][63:0] == 64'(e.index[1]);
    endfunction

    // Each set is an epoch presented after the one of the set before. An epoch left out must be the
    // first of a schedule whose commit cut the epoch before it, which is how B's epoch 0 is dropped
    // at opening.
    function automatic void match_sets();
      int p = 0;
      for (int s = 0; s * int'(SetRecords) < ring_records.size(); s++) begin
        record_t head = ring_records[s*SetRecords];
        int from = p;
        while (p < shown.size() && !same_epoch(shown[p], head)) p++;
        if (p == shown.size()) begin
          soft_check(1'b0, $sformatf(
                     "set %0d (epoch %0d at %0d / %0d) is no epoch presented after the one of the set before",
                     s, head[2][127:96], head[0][127:64], head[1][63:0]));
          p = from;
          matched.push_back(-1);
          continue;
        end
        for (int q = from; q < p; q++) begin
          bit allowed = shown[q].number == 0 && q > 0 && shown[q-1].cut &&
              shown[q-1].schedule == shown[q].schedule - 1;
          dropped_first++;
          soft_check(allowed, $sformatf("epoch %0d of schedule %0d at %0d is missing from the ring",
                                        shown[q].number, shown[q].schedule, shown[q].index[0]));
        end
        matched.push_back(p);
        set_of[p] = s;
        p++;
      end
    endfunction

    // Entries of this scenario: a cut epoch is cut before any lane was offered it (held by the
    // gatherer behind A's epoch 0, or by the front-end rule for an epoch 2^24 samples ahead), A's
    // epoch 0 reaches every lane a block ahead, and B's is offered only after the lanes have passed
    // its block.
    function automatic int kind_expected(int c, shown_epoch_t e, int seen);
      if (e.cut) return int'(EntryCut);
      if (!strobe_track_of.exists(c)) return int'(EntryDisabled);
      if (schedules[e.schedule].second && seen == int'(EntryStopped)) return seen;
      return int'(EntryPresent);
    endfunction

    function automatic void check_set(int s, int p);
      shown_epoch_t e = shown[p];
      schedule_t plan = schedules[e.schedule];
      chandle h = nen_model_epoch_new(int'(e.number), e.index[0], e.index[1]);
      record_t head = ring_records[s*SetRecords];
      int unsigned errors_before = record_errors;
      int expected[Bands];
      bit measured[Bands];
      bit skew_either;
      bit skew_known;
      logic [95:0] want_time[Bands];
      string where = $sformatf("set %0d, schedule %0d (%s of round %0d) epoch %0d at %0d / %0d", s, e.schedule,
                               plan.second ? "B" : "A", plan.round, e.number, e.index[0], e.index[1]);

      nen_model_epoch_channels(h, Channels);
      nen_model_epoch_absence(h, 0, 0, int'(e.cut));
      soft_check(head[0][55] == e.cut, $sformatf("%s: cut %0d, a commit %s it while it was presented", where,
                                                 head[0][55], e.cut ? "met" : "never met"));
      if (e.number == 0 && !plan.second) first_sets++;

      // entries in channel order
      for (int c = 0; c < int'(Channels); c++) begin
        record_t r = ring_records[s*SetRecords+1+c];
        int seen = int'(r[0][50:48]);
        int kind = kind_expected(c, e, seen);
        int b = c / int'(BandChannels);
        soft_check(r[0][7:0] == 8'h03 && int'(r[0][15:8]) == c && r[1][127:96] == 32'(e.number),
                   $sformatf("%s: record %0d is %h, channel %0d of epoch %0d", where, c + 1, r[0][7:0],
                             r[0][15:8], r[1][127:96]));
        soft_check(seen == kind, $sformatf("%s: channel %0d has entry %0d, expected %0d", where, c, seen, kind));
        if (kind == int'(EntryPresent) && strobe_track_of.exists(c)) begin
          int k = strobe_track_of[c];
          longint index = e.index[b];
          epoch_latch_t l = tracks[k].latch[index];
          int flags = {
            l.flags.band_gen, 3'b0, l.flags.blanked, l.flags.overrun, l.flags.overflow, l.flags.gap, l.flags.valid
          };
          nen_model_epoch_entry(h, c, int'(EntryPresent), 0, tracks[k].latch_gen[index],
                                tracks[k].latch_mode[index], flags, longint'(l.code_frac), int'(l.code_chip),
                                int'(l.code_epoch), int'(l.carr_phase), int'(l.carr_whole), int'(l.dump_count));
          present_latches++;
        end else if (kind != int'(EntryCut)) begin
          nen_model_epoch_entry(h, c, kind, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end
      end

      // entry times of the epoch's own samples, or unmeasured
      for (int b = 0; b < Bands; b++) begin
        longint p_own;
        logic [95:0] seen_time = head[2+b][95:0];
        expected[b] = entry_expected(b, e, p_own);
        measured[b] = (expected[b] == 2) ? head[0][50+b] : expected[b] == 1;
        want_time[b] = time_base(p_own);
        if (expected[b] == 2) either_count++;
        if (measured[b]) measured_count[b]++;
        else unmeasured_count[b]++;
        begin
          string own = (p_own < 0) ? "was not presented while its schedule stood" :
              $sformatf("was presented in cycle %0d", p_own);
          string seen_text = head[0][50+b] ? $sformatf("measured %h, %s", seen_time, whose_entry(b, time_cycle(seen_time))) :
              "unmeasured";
          soft_check(head[0][50+b] == measured[b], $sformatf("%s: band %0d entry time %s, and its sample %s%s",
                                                           where, b, seen_text, own, next_commit_text(e.schedule)));
        end
        if (measured[b] && head[0][50+b]) begin
          soft_check(seen_time == want_time[b], $sformatf(
                     "%s: band %0d entry time %h, expected %h of its sample presented in cycle %0d; the time is %s",
                     where, b, seen_time, want_time[b], p_own,
                     whose_entry(b, time_cycle(seen_time))));
          soft_check(p_own >= captured[b][e.index[b]] && p_own <= captured[b][e.index[b]] + EntryLatencyMax,
                     $sformatf("%s: band %0d sample captured in cycle %0d, presented in cycle %0d", where, b,
                               captured[b][e.index[b]], p_own));
        end
        nen_model_epoch_time(h, b, int'(measured[b]), int'(measured[b] && nen_top_entry_pkg::damaged(b, e.index[b])),
                             longint'(want_time[b][95:32]), int'(want_time[b][31:0]));
      end

      // skew of both entries, when both strobes came before the next commit
      skew_either = (expected[0] == 2 || expected[1] == 2) && measured[0] && measured[1];
      skew_known = skew_either ? head[0][52] : (measured[0] && measured[1]);
      soft_check(head[0][52] == skew_known, $sformatf("%s: skew %s, entry times %0d and %0d measured", where,
                                                      head[0][52] ? "known" : "unknown", measured[0], measured[1]));
      nen_model_epoch_skew(h, int'(skew_known), longint'(want_time[1] - want_time[0]));

      // every record bit-exact, with the times and skew left unmeasured masked
      for (int r = 0; r < int'(SetRecords); r++) begin
        record_t rec = ring_records[s*SetRecords+r];
        for (int beat = 0; beat < RecordBeats; beat++) begin
          logic [127:0] want = model_beat(h, r, beat);
          logic [127:0] mask = '1;
          if (beat == 0) mask[31:16] = '0;
          if (r == 0 && beat == 1 && !skew_known) mask[127:64] = '0;
          if (r == 0 && beat >= 2 && !measured[beat-2]) mask[95:0] = '0;
          if ((rec[beat] & mask) != (want & mask)) begin
            if (record_errors < ShowLimit)
              $display("%s record %0d beat %0d: %h, model %h (differs in %h)", where, r, beat, rec[beat], want,
                       (rec[beat] ^ want) & mask);
            record_errors++;
          end
          checks++;
        end
      end
      if (record_errors != errors_before)
        soft_check(1'b0, $sformatf("%s: %0d record beats differ from the model", where,
                                   record_errors - errors_before));
      nen_model_epoch_free(h);
    endfunction

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_epoch_strobe();
      logic [31:0] data;
      int unsigned seed;
      int folded[$];
      longint first_a[Rounds];
      longint first_b[Rounds];
      longint offsets_b[Rounds];

      watchdog_cycles = 600_000;
      if ($value$plusargs("strobe_seed=%d", seed)) rand_state = seed * 32'h9e3779b9 + 32'h1;
      nen_top_commit_pkg::enabled = 1'b1;
      nen_top_entry_pkg::enabled = 1'b1;
      short_code_bands(100.0, -100.0, 61);
      for (int b = 0; b < Bands; b++) begin
        fe_cfg[b] = '0;
        fe_cfg[b].gain = 8'd32;
      end
      model_init();
      core_up();
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      foreach (named_channels[j]) add_folded(folded, named_channels[j]);
      foreach (folded[j]) start_strobe_track(folded[j]);
      bands_up();
      for (int b = 0; b < Bands; b++) wait_band_index(b, RoundsFromBlock * 512);
      ring_setup(1, RingLog2);
      take_reference();
      $display("[cycle %0d] channels %p running, time base %h at cycle %0d", cycle, folded, capture_time,
               capture_cycle + 3);

      // ROUNDS
      for (int round = 0; round < Rounds; round++) begin
        longint block = newest(0) / 512 + longint'(pick(2, 3));
        longint a = block * 512 + longint'(pick(0, FirstSpread - 1));
        int unsigned period = (pick(0, 1) == 1) ? LongPeriod : 0;
        longint offset_a = longint'(pick(0, 2 * OffsetMax)) - OffsetMax;
        longint passed = longint'(pick(PassedMin, PassedMax));
        longint b;
        longint offset_b;
        longint input_at_b;

        commit_schedule(1'b1, a, period, offset_a, round, 1'b0);
        wait_band_index(0, a + passed + 1);
        b = newest(0) + longint'(pick(AheadMin, AheadMax));
        offset_b = longint'(pick(0, 2 * OffsetMax)) - OffsetMax;
        check(b / 512 == a / 512, $sformatf("round %0d: B %0d outside the block of A %0d", round, b, a));
        commit_schedule(1'b1, b, LongPeriod, offset_b, round, 1'b1);
        input_at_b = newest(0);
        first_a[round] = a;
        first_b[round] = b;
        offsets_b[round] = offset_b;
        $display("[cycle %0d] round %0d: A %0d (period %0d, offset %0d) committed in cycle %0d, B %0d (offset %0d) in cycle %0d with band 0 at %0d",
                 cycle, round, a, period, offset_a, commit_cycle(commits - 1), b, offset_b, commit_cycle(commits),
                 input_at_b);

        wait_band_index(0, input_at_b + BlocksToDisable * 512);
        commit_schedule(1'b0, b, LongPeriod, offset_b, round, 1'b1);
        repeat (QuietCycles) @(posedge clk);
        read_measurement();
      end

      // every presented epoch completed or dropped
      for (int tries = 0; tries < 20 && longint'(completed) + longint'(dropped) < shown.size(); tries++) begin
        repeat (1000) @(posedge clk);
        read_measurement();
      end
      check(ring_records.size() % SetRecords == 0, $sformatf(
            "%0d records in the measurement ring, not whole sets of %0d", ring_records.size(), SetRecords));
      soft_check(ring_records.size() / SetRecords == completed, $sformatf(
                 "%0d sets in the measurement ring, EPOCH_COMPLETED %0d", ring_records.size() / SetRecords,
                 completed));
      soft_check(longint'(completed) + longint'(dropped) == shown.size(), $sformatf(
                 "%0d epochs presented, EPOCH_COMPLETED %0d, EPOCH_DROPPED %0d", shown.size(), completed, dropped));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("measurement ring dropped %0d records", data));
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data[1:0] == 2'b00, $sformatf("epoch bands %b with no band reset", data[1:0]));
      for (int b = 0; b < Bands; b++) check_band_clean(b);

      // PRESENTED EPOCHS
      foreach (shown[p]) begin
        schedule_t plan = schedules[shown[p].schedule];
        longint want0 = plan.first + shown[p].number * longint'(plan.period);
        soft_check(plan.enabled && shown[p].index[0] == want0 && shown[p].index[1] == want0 + plan.offset &&
                   shown[p].number == ((p > 0 && shown[p-1].schedule == shown[p].schedule) ? shown[p-1].number + 1 : 0),
                   $sformatf("epoch %0d of schedule %0d presented at %0d / %0d", shown[p].number, shown[p].schedule,
                             shown[p].index[0], shown[p].index[1]));
      end

      // B's entries while A's epoch 0 was open, the case the scenario exists for
      for (int round = 0; round < Rounds; round++) begin
        realtime left_ps = 0;
        foreach (left[k]) if (left[k].number == 0 && left[k].index0 == first_a[round]) left_ps = left[k].at_ps;
        soft_check(left_ps > 0, $sformatf("round %0d: no epoch record of A's epoch 0 left the gatherer", round));
        for (int b = 0; b < Bands; b++) begin
          longint index = first_b[round] + longint'(b) * offsets_b[round];
          longint p = presented(b, index);
          if (left_ps > 0 && p >= 0 && p + 1 < cycle_of(left_ps)) exposures[b]++;
        end
      end
      soft_check(exposures[0] == Rounds, $sformatf(
                 "B's band-0 sample presented while A's epoch 0 was open in %0d of %0d rounds", exposures[0],
                 Rounds));

      // RECORD SETS
      match_sets();
      for (int b = 0; b < Bands; b++) begin
        longint block;
        published(b, block);
        feed(b, (block + 1) * 512);
      end
      foreach (tracks[k]) begin
        longint samples[$];
        foreach (matched[s]) begin
          record_t r;
          if (matched[s] < 0) continue;
          r = ring_records[s*SetRecords+1+tracks[k].channel];
          if (r[0][50:48] == 3'(EntryPresent)) samples.push_back(shown[matched[s]].index[tracks[k].band]);
        end
        model_latches(k, samples);
      end
      foreach (matched[s]) if (matched[s] >= 0) check_set(s, matched[s]);
      soft_check(first_sets == Rounds, $sformatf("%0d sets of A's epoch 0 in the ring, %0d rounds", first_sets,
                                                 Rounds));

      // RESULTS
      $display("%0d epoch commits, %0d epochs presented, %0d sets in the measurement ring (%0d of A's epoch 0), %0d first epochs dropped",
               commits, shown.size(), matched.size(), first_sets, dropped_first);
      $display("entry times measured %0d / %0d, unmeasured %0d / %0d (band 0 / band 1), %0d on a commit's edge; %0d present latches",
               measured_count[0], measured_count[1], unmeasured_count[0], unmeasured_count[1], either_count,
               present_latches);
      $display("B's sample presented while A's epoch 0 was open: band 0 in %0d, band 1 in %0d of %0d rounds",
               exposures[0], exposures[1], Rounds);
      check(record_errors == 0 || soft_failures > 0, "record differences not counted");
      check(nen_top_entry_pkg::order_errors == 0, "the entry timer saw a sample index out of order");
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioEpochStrobe);
      run_epoch_strobe();
      finish_scenario();
    end
  end
