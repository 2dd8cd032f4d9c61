  // PORT PROBE
  bind nen_time nen_top_commit_probe u_commit_probe (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .commit_i(commit_i),
      .epoch_o (epoch_o)
  );

  bind nen_epoch nen_top_commit_record_probe u_commit_record_probe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_o      (rec_o)
  );

  // EPOCH COMMITS WHILE EPOCHS ARE HANDED TO THE LANES
  if (1) begin : g_epoch_commit
    import nen_model_epoch_dpi::*;
    import nen_top_commit_pkg::*;

    localparam bit Small = Channels != 72;
    localparam int Rounds = Small ? 120 : 300;
    localparam longint StartBlock = 4;
    localparam longint RoundsFromBlock = 10;  // every epoch sample lies after the tracks' first samples
    localparam int unsigned BehindMax = 1500;  // EPOCH_FIRST below the newest band-0 index
    localparam int OffsetMax = 300;
    localparam int DelayMin = 20;
    localparam int DelayMax = 250;
    localparam int QuietCycles = 3000;
    localparam int unsigned FinalPeriod = 1300;
    localparam longint FinalCycles = 57_984;
    localparam longint PollCycles = 1000;
    localparam int RingLog2 = 20;  // 16,383 records, read every round
    localparam int unsigned SetRecords = 1 + Channels;
    localparam longint EntryLatencyMax = 400;
    localparam int ShowLimit = 40;

    // The latest epoch sample of a round lies at most 300 samples after the newest band-0 index,
    // and the bands stay within a few samples of each other. Its block closes within 812 samples
    // (6,500 cycles), and the ring's publication, the lane's pass and two sets leaving take about
    // 1,000 cycles more. Every epoch presented by the end of a round must therefore be completed or
    // dropped within 10,000 cycles.
    localparam longint OpenBound = 10_000;

    // An epoch of the last schedule is due once both bands are a block past the end of the block
    // that holds its sample, which leaves half a block for the publication, the pass and the set.
    localparam longint DueLag = 1024;

    // The default build only reports its commits in an epoch's first cycle, which are rarer there
    // because its sets take longer to leave.
    localparam bit MeetAtDefault = 1'b0;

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
    } commit_track_t;

    commit_track_t tracks[$];
    int commit_track_of[int];
    longint time_zero;

    task automatic start_commit_track(int channel);
      commit_track_t t;
      t.channel = channel;
      t.band = channel / BandChannels;
      t.cfg = random_vector_cfg(StartBlock);
      stage_channel(t.cfg);
      commit_channel(channel, CommitStart, t.generation);
      t.model = nen_model_chan_new(channel);
      check(model_chan_start(t.model, t.cfg) == 0, "model start");
      nen_model_chan_set_generation(t.model, t.generation);
      commit_track_of[channel] = tracks.size();
      tracks.push_back(t);
    endtask

    // Model latches of track k at the given samples, in ascending order, one epoch at a time.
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
    // SAMPLE CAPTURE
    // ==========================================================================
    // Core cycle of the sample clock edge that captured each index, by index.
    longint captured[Bands][$];

    for (genvar b = 0; b < Bands; b++) begin : g_capture
      initial begin
        wait (scenario == ScenarioEpochCommit);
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

    // time base value in 2^-32 sample at core cycle m, nominal rate and no steering
    function automatic logic [95:0] time_base(longint m);
      longint ticks = m - time_zero - 4;
      if (ticks < 0) ticks = 0;
      return 96'(ticks) << 29;
    endfunction

    // ==========================================================================
    // SCHEDULES
    // ==========================================================================
    typedef struct {
      bit          enabled;
      longint      first;
      int unsigned period;
      longint      offset;
    } schedule_t;

    schedule_t schedules[int];  // by epoch commits up to and including its own
    int unsigned commits;

    task automatic commit_schedule(bit enable, longint first, int unsigned period, longint offset);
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
      schedules[int'(commits)] = s;
    endtask

    // ==========================================================================
    // MEASUREMENT RING
    // ==========================================================================
    bit ring_running;
    record_t ring_records[$];

    task automatic read_measurement();
      logic [31:0] wr_ptr;
      longint size = longint'(1) << RingLog2;
      if (!ring_running) return;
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
    endtask

    // ==========================================================================
    // ACCOUNTING
    // ==========================================================================
    // Epochs presented by the end of each round, to be completed or dropped within OpenBound.
    typedef struct {
      int     round;
      int     presented;
      longint at;
    } snapshot_t;

    snapshot_t pending[$];
    logic [31:0] completed;
    logic [31:0] dropped;
    longint longest_open;  // cycles from a snapshot to the read that found it accounted
    int unsigned late_snapshots;

    task automatic account();
      longint now;
      rd(TrackBlock + RegTrackEpochCompleted, completed);
      rd(TrackBlock + RegTrackEpochDropped, dropped);
      now = longint'(cycle);
      check(longint'(completed) + longint'(dropped) <= shown.size(), $sformatf(
            "EPOCH_COMPLETED %0d and EPOCH_DROPPED %0d, %0d epochs presented", completed, dropped,
            shown.size()));
      while (pending.size() > 0) begin
        if (longint'(completed) + longint'(dropped) >= pending[0].presented) begin
          if (now - pending[0].at > longest_open) longest_open = now - pending[0].at;
          void'(pending.pop_front());
        end else if (now - pending[0].at > OpenBound) begin
          late_snapshots++;
          soft_check(1'b0, $sformatf(
                     "round %0d: %0d epochs presented by cycle %0d, %0d completed and %0d dropped %0d cycles later",
                     pending[0].round, pending[0].presented, pending[0].at, completed, dropped,
                     now - pending[0].at));
          void'(pending.pop_front());
        end else break;
      end
    endtask

    function automatic void snapshot(int round);
      snapshot_t s;
      s.round = round;
      s.presented = shown.size();
      s.at = longint'(cycle);
      pending.push_back(s);
    endfunction

    // every pending snapshot resolved, within its bound or not
    task automatic drain_pending();
      while (pending.size() > 0) begin
        repeat (200) @(posedge clk);
        read_measurement();
        account();
      end
    endtask

    function automatic bit same_epoch(shown_epoch_t e, record_t head);
      return head[2][127:96] == 32'(e.number) && head[0][127:64] == 64'(e.index[0]) &&
          head[1][63:0] == 64'(e.index[1]);
    endfunction

    int final_schedule;
    int unsigned record_errors;
    int unsigned cut_sets;
    int unsigned meeting_sets;
    int unsigned final_sets;
    int unsigned kind_count[int];
    int unsigned present_latches;
    int unsigned measured_entries;
    int matched[$];  // presented epoch of each set in the ring
    int unsigned skipped_running;  // presented epochs between the first set in the ring and the last

    // The sets of the ring against the presented epochs: each one an epoch presented after the set
    // before it, so none is written twice and every gap is an epoch dropped.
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
        if (s > 0) begin
          for (int q = from; q < p; q++) begin
            skipped_running++;
            soft_check(shown[q].number == 0, $sformatf(
                       "epoch %0d of schedule %0d missing from the ring, and only the first epoch after a commit may be dropped",
                       shown[q].number, shown[q].schedule));
          end
        end
        matched.push_back(p);
        p++;
      end
    endfunction

    function automatic bit kind_allowed(int kind, int channel, shown_epoch_t e);
      bit running = commit_track_of.exists(channel);
      if (e.meeting) return kind == int'(EntryCut);
      if (e.cut && kind == int'(EntryCut)) return 1'b1;
      if (!running) return kind == int'(EntryDisabled);
      if (e.schedule == final_schedule) return kind == int'(EntryPresent);
      return kind == int'(EntryPresent) || kind == int'(EntryStopped);
    endfunction

    // The entry time of band b may be measured only for epoch 0 of a schedule whose sample left the
    // front end after the commit (period 0 keeps the watch on that sample), and in the last schedule
    // it must be.
    function automatic bit measured_allowed(int b, shown_epoch_t e);
      longint index = e.index[b];
      longint commit_cycle = cycle_of(commit_ps[e.schedule-1]);
      if (index >= captured[b].size()) return 1'b0;
      if (schedules[e.schedule].period == 0 && e.number != 0) return 1'b0;
      return captured[b][index] + EntryLatencyMax >= commit_cycle;
    endfunction

    int presents[int];  // present latches by schedule and channel

    // The presented epochs and commits around epoch p, for a set cut other than expected
    function automatic void show_context(int p);
      int from = (p > 4) ? p - 4 : 0;
      int upto = (p + 4 < shown.size()) ? p + 4 : shown.size() - 1;
      for (int q = from; q <= upto; q++)
        $display("  presented %0d: schedule %0d epoch %0d opened in cycle %0d%s%s", q, shown[q].schedule,
                 shown[q].number, cycle_of(shown[q].opened_ps), shown[q].cut ? ", cut" : "",
                 shown[q].meeting ? ", commit in its first cycle" : "");
      for (int j = shown[p].schedule - 1; j <= shown[p].schedule + 3 && j < commit_ps.size(); j++)
        if (j >= 0) $display("  commit %0d in cycle %0d", j + 1, cycle_of(commit_ps[j]));
      foreach (left[k])
        if (left[k].number == shown[p].number && left[k].index0 == shown[p].index[0])
          $display("  its epoch record left the gatherer in cycle %0d%s", cycle_of(left[k].at_ps),
                   left[k].cut ? ", cut" : "");
    endfunction

    function automatic void check_set(int s, int p);
      shown_epoch_t e = shown[p];
      schedule_t plan = schedules[e.schedule];
      chandle h = nen_model_epoch_new(int'(e.number), e.index[0], e.index[1]);
      record_t head = ring_records[s*SetRecords];
      int unsigned errors_before = record_errors;
      bit measured[Bands];
      bit skew_known = head[0][52];
      bit final_set = e.schedule == final_schedule;
      string where = $sformatf("set %0d, schedule %0d epoch %0d at %0d / %0d", s, e.schedule, e.number,
                               e.index[0], e.index[1]);

      nen_model_epoch_channels(h, Channels);
      nen_model_epoch_absence(h, 0, 0, int'(e.cut));
      if (head[0][55] != e.cut) show_context(p);
      if (e.cut) cut_sets++;
      if (e.meeting) meeting_sets++;
      if (final_set) final_sets++;

      // entries in channel order, each of a kind the rules allow
      for (int c = 0; c < int'(Channels); c++) begin
        record_t r = ring_records[s*SetRecords+1+c];
        int kind = int'(r[0][50:48]);
        int b = c / int'(BandChannels);
        kind_count[kind]++;
        soft_check(r[0][7:0] == 8'h03 && int'(r[0][15:8]) == c && r[1][127:96] == 32'(e.number),
                   $sformatf("%s: record %0d is %h, channel %0d of epoch %0d", where, c + 1, r[0][7:0],
                             r[0][15:8], r[1][127:96]));
        soft_check(kind_allowed(kind, c, e), $sformatf("%s%s%s: channel %0d has entry %0d", where,
                                                       e.cut ? ", cut" : "", e.meeting ? " in its first cycle" : "",
                                                       c, kind));
        if (kind == int'(EntryPresent) && commit_track_of.exists(c)) begin
          int k = commit_track_of[c];
          longint index = e.index[b];
          epoch_latch_t l = tracks[k].latch[index];
          int flags = {
            l.flags.band_gen, 3'b0, l.flags.blanked, l.flags.overrun, l.flags.overflow, l.flags.gap, l.flags.valid
          };
          int key = e.schedule * 256 + c;
          presents[key] = presents.exists(key) ? presents[key] + 1 : 1;
          soft_check(presents[key] == 1 || plan.period != 0, $sformatf(
                     "%s: channel %0d latched a second epoch on one sample", where, c));
          nen_model_epoch_entry(h, c, int'(EntryPresent), 0, tracks[k].latch_gen[index],
                                tracks[k].latch_mode[index], flags, longint'(l.code_frac), int'(l.code_chip),
                                int'(l.code_epoch), int'(l.carr_phase), int'(l.carr_whole), int'(l.dump_count));
          present_latches++;
        end else if (kind != int'(EntryCut)) begin
          nen_model_epoch_entry(h, c, kind, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end
      end

      // entry times and skew as far as the hardware may have measured them
      for (int b = 0; b < Bands; b++) begin
        measured[b] = head[0][50+b];
        if (final_set) soft_check(measured[b], $sformatf("%s: band %0d entry time not measured", where, b));
        else soft_check(!measured[b] || measured_allowed(b, e), $sformatf(
                        "%s: band %0d entry time measured, its sample left the front end before the commit",
                        where, b));
        if (measured[b]) begin
          logic [95:0] at = head[2+b][95:0];
          longint m = captured[b][e.index[b]];
          measured_entries++;
          soft_check(at >= time_base(m - 2) && at <= time_base(m + EntryLatencyMax), $sformatf(
                     "%s band %0d: entry time %h, sample captured at time %h", where, b, at, time_base(m)));
        end
        nen_model_epoch_time(h, b, int'(measured[b]), 0, 0, 0);
      end
      if (final_set) soft_check(skew_known, $sformatf("%s: skew not measured", where));
      soft_check(!skew_known || (measured[0] && measured[1]), $sformatf(
                 "%s: skew known without both entry times", where));
      if (skew_known && measured[0] && measured[1])
        soft_check(head[1][127:64] == 64'(head[3][95:0] - head[2][95:0]), $sformatf(
                   "%s: skew %h, entry times differ by %h", where, head[1][127:64],
                   64'(head[3][95:0] - head[2][95:0])));
      nen_model_epoch_skew(h, int'(skew_known), 0);

      // every record bit-exact apart from the times and the skew
      for (int r = 0; r < int'(SetRecords); r++) begin
        record_t rec = ring_records[s*SetRecords+r];
        for (int beat = 0; beat < RecordBeats; beat++) begin
          logic [127:0] want = model_beat(h, r, beat);
          logic [127:0] mask = '1;
          if (beat == 0) mask[31:16] = '0;
          if (r == 0 && beat == 1) mask[127:64] = '0;
          if (r == 0 && beat >= 2) mask[95:0] = '0;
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
    task automatic run_epoch_commit();
      logic [31:0] data;
      longint first;
      longint offset;
      longint span_start;
      longint span_newest;
      longint end_newest;
      longint end_seen;
      longint final_first;
      longint final_offset;
      longint final_index[Bands];
      int due;
      int unsigned in_span;
      int unsigned second_commits = 0;
      int unsigned seed;
      logic [31:0] completed_base;
      logic [31:0] dropped_base;
      real rate;

      watchdog_cycles = 1_500_000;
      if ($value$plusargs("commit_seed=%d", seed)) rand_state = seed * 32'h9e3779b9 + 32'h1;
      nen_top_commit_pkg::enabled = 1'b1;
      short_code_bands(100.0, -100.0, 57);
      for (int b = 0; b < Bands; b++) begin
        fe_cfg[b] = '0;
        fe_cfg[b].gain = 8'd32;
      end
      model_init();
      #1ps rst_n = 1'b0;
      repeat (20) @(posedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      time_zero = cycle;
      repeat (200) @(posedge clk);
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      start_commit_track(fold_channel(0));
      start_commit_track(fold_channel(36));
      bands_up();
      for (int b = 0; b < Bands; b++) wait_band_index(b, RoundsFromBlock * 512);
      $display("[cycle %0d] channels %0d and %0d running, %0d rounds", cycle, tracks[0].channel,
               tracks[1].channel, Rounds);

      // ROUNDS
      // Period 0 puts every epoch on a sample that has passed, so the epochs follow one another as
      // fast as the gatherer drops or writes them, and a commit meets them at random cycles.
      for (int round = 0; round < Rounds; round++) begin
        if (round == Rounds / 2) begin
          rd(TrackBlock + RegTrackEpochCompleted, data);
          check(data == 0, $sformatf("%0d sets completed with the measurement ring idle", data));
          ring_setup(1, RingLog2);
          ring_running = 1'b1;
          $display("[cycle %0d] measurement ring running from round %0d", cycle, round);
        end
        first = newest(0) - longint'(pick(0, BehindMax));
        offset = longint'(pick(0, 2 * OffsetMax)) - OffsetMax;
        commit_schedule(1'b1, first, 0, offset);
        repeat (pick(DelayMin, DelayMax)) @(posedge clk);
        if (pick(0, 9) < 3) begin
          commit_schedule(1'b0, first, 0, offset);
          second_commits++;
        end
        snapshot(round);
        read_measurement();
        account();
      end

      // SCHEDULE OFF
      commit_schedule(1'b0, first, 0, offset);
      snapshot(Rounds);
      repeat (QuietCycles) @(posedge clk);
      read_measurement();
      account();
      drain_pending();
      $display("[cycle %0d] %0d rounds, %0d epoch commits, %0d epochs presented, %0d in a commit's cycle; EPOCH_COMPLETED %0d, EPOCH_DROPPED %0d",
               cycle, Rounds, commits, shown.size(), meetings, completed, dropped);

      // LAST SCHEDULE
      // Its first sample lies two to three blocks ahead, so every epoch waits for the lanes' passes.
      final_first = newest(0) + 1024 + longint'(pick(0, 512));
      final_offset = longint'(pick(0, 2 * OffsetMax)) - OffsetMax;
      completed_base = completed;
      dropped_base = dropped;
      commit_schedule(1'b1, final_first, FinalPeriod, final_offset);
      final_schedule = int'(commits);
      span_start = longint'(cycle);
      span_newest = newest(0);
      rate = CorePeriodPs / u_rf0.period_ps();
      end_newest = span_newest + longint'($floor(real'(FinalCycles) * rate));
      in_span = (end_newest >= final_first) ? int'((end_newest - final_first) / FinalPeriod) + 1 : 0;
      check(in_span >= 4, $sformatf("%0d epochs of the last schedule in its span", in_span));
      end_seen = -1;
      while (end_seen < 0) begin
        // the last wait ends exactly with the span, ahead of the register accesses
        if (longint'(cycle) + 2 * PollCycles > span_start + FinalCycles) begin
          while (longint'(cycle) < span_start + FinalCycles) @(posedge clk);
          end_seen = newest(0);
        end else begin
          repeat (PollCycles) @(posedge clk);
        end
        due = 0;
        for (longint k = 0; k < 64; k++) begin
          longint index0 = final_first + k * FinalPeriod;
          if (index0 + DueLag <= newest(0) && index0 + final_offset + DueLag <= newest(1)) due++;
        end
        read_measurement();
        account();
        soft_check(completed - completed_base >= due && dropped == dropped_base, $sformatf(
                   "last schedule: %0d epochs due at band-0 index %0d, %0d completed and %0d dropped",
                   due, newest(0), completed - completed_base, dropped - dropped_base));
      end
      soft_check(end_seen >= end_newest - 1 && end_seen <= end_newest + 1, $sformatf(
                 "band 0 at index %0d after the span, %0d predicted from its rate", end_seen, end_newest));

      // every epoch of the span due, then complete
      final_index[0] = final_first + longint'(in_span - 1) * FinalPeriod;
      final_index[1] = final_index[0] + final_offset;
      for (int b = 0; b < Bands; b++) wait_band_index(b, final_index[b] + DueLag + 1);
      read_measurement();
      account();
      soft_check(completed - completed_base >= in_span && dropped == dropped_base, $sformatf(
                 "last schedule: %0d epochs in the span of %0d cycles, %0d completed and %0d dropped",
                 in_span, FinalCycles, completed - completed_base, dropped - dropped_base));
      $display("[cycle %0d] last schedule from %0d, period %0d, offset %0d: %0d epochs in the span, %0d completed",
               cycle, final_first, FinalPeriod, final_offset, in_span, completed - completed_base);

      // every set published, with no set completing meanwhile
      for (int tries = 0; tries < 4; tries++) begin
        logic [31:0] seen = completed;
        repeat (500) @(posedge clk);
        read_measurement();
        account();
        if (completed == seen) break;
      end
      check(ring_records.size() % SetRecords == 0, $sformatf(
            "%0d records in the measurement ring, not whole sets of %0d", ring_records.size(), SetRecords));
      soft_check(ring_records.size() / SetRecords == completed, $sformatf(
                 "%0d sets in the measurement ring, EPOCH_COMPLETED %0d", ring_records.size() / SetRecords,
                 completed));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("measurement ring dropped %0d records", data));
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data[1:0] == 2'b00, $sformatf("epoch bands %b with no band reset", data[1:0]));
      for (int b = 0; b < Bands; b++) check_band_clean(b);

      // PRESENTED EPOCHS
      // Each follows its schedule, and at most the two newest, of the last schedule and not yet
      // due, are still open.
      check(probe_errors == 0, "a commit met a presented epoch that the probe had not seen open");
      foreach (shown[p]) begin
        schedule_t plan = schedules[shown[p].schedule];
        longint want0 = plan.first + shown[p].number * longint'(plan.period);
        soft_check(plan.enabled && shown[p].index[0] == want0 && shown[p].index[1] == want0 + plan.offset &&
                   shown[p].number == ((p > 0 && shown[p-1].schedule == shown[p].schedule) ? shown[p-1].number + 1 : 0),
                   $sformatf("epoch %0d of schedule %0d presented at %0d / %0d", shown[p].number, shown[p].schedule,
                             shown[p].index[0], shown[p].index[1]));
      end
      begin
        longint open = longint'(shown.size()) - longint'(completed) - longint'(dropped);
        soft_check(open >= 0 && open <= 2, $sformatf("%0d epochs presented, %0d completed, %0d dropped",
                                                     shown.size(), completed, dropped));
        for (longint q = longint'(shown.size()) - open; q < shown.size() && q >= 0; q++)
          soft_check(shown[q].schedule == final_schedule && shown[q].number >= in_span, $sformatf(
                     "epoch %0d of schedule %0d still open at the end", shown[q].number, shown[q].schedule));
      end

      // RECORD SETS
      // The channel models latch every sample that a present entry names.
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
      soft_check(final_sets >= in_span, $sformatf("%0d sets of the last schedule, %0d in its span", final_sets,
                                                 in_span));

      // RESULTS
      $display("%0d epoch commits (%0d second commits of a round), %0d epochs presented, %0d of them in a commit's cycle",
               commits, second_commits, shown.size(), meetings);
      $display("%0d sets in the measurement ring (%0d cut, %0d opened in a commit's cycle, %0d of the last schedule), %0d epochs skipped and dropped while it ran",
               matched.size(), cut_sets, meeting_sets, final_sets, skipped_running);
      $display("EPOCH_COMPLETED %0d, EPOCH_DROPPED %0d, latch records by entry %p, %0d present latches, %0d entry times",
               completed, dropped, kind_count, present_latches, measured_entries);
      $display("longest wait for the epochs of a round: %0d cycles (bound %0d), %0d rounds beyond it", longest_open,
               OpenBound, late_snapshots);
      soft_check(cut_sets > 0, "no cut set in the measurement ring");
      if (Small || MeetAtDefault)
        soft_check(meetings > 0, "no epoch commit fell in the first cycle of a presented epoch");
      check(record_errors == 0 || soft_failures > 0, "record differences not counted");
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioEpochCommit);
      run_epoch_commit();
      finish_scenario();
    end
  end
