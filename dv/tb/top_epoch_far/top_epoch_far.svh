  // FIRST EPOCH INDICES 2^32 OR MORE SAMPLES AHEAD
  if (1) begin : g_epoch_far
    import nen_model_epoch_dpi::*;
    import nen_top_commit_pkg::*;

    localparam bit Small = Channels != 72;
    localparam int Rounds = Small ? 6 : 5;
    localparam int LanesPerBand = CFG.lanes_per_band;
    localparam longint BlockSamples = 512;
    localparam longint StartBlock = 4;
    localparam longint FirstRoundIndex = 8000;  // band 0 before the first round
    localparam int RingLog2 = 20;  // 16,383 records, read at every poll
    localparam int unsigned SetRecords = 1 + Channels;
    localparam int unsigned RunPeriod = 1300;  // earlier and last schedules
    localparam int unsigned FarPeriodMin = 1300;
    localparam int unsigned FarPeriodMax = 3000;
    localparam int unsigned FarBehindMax = 4000;  // EPOCH_FIRST_LO below the newest band-0 index
    localparam int unsigned OffsetMax = 300;
    localparam int unsigned FarWaitMin = 2000;
    localparam int unsigned FarWaitMax = 6000;
    localparam longint LastCycles = 57_984;
    localparam longint PollCycles = 1000;
    localparam longint Unbounded = 64'h3fff_ffff_ffff_ffff;  // no later commit
    localparam int ShowLimit = 40;

    // The crossing schedule's period is 2^32 minus 2,000 to 4,000 samples, so epoch 1 lies just
    // past a multiple of 2^32 and its low word is below the samples already delivered.
    localparam int unsigned CrossingBackMin = 2000;
    localparam int unsigned CrossingBackMax = 4000;

    // An epoch of a running schedule is due once both bands are a block past the end of the
    // block that holds its sample, which leaves half a block for the publication, the pass and
    // the set.
    localparam longint DueLag = 1024;

    // A cut epoch completes at once, so its set has left well within this many cycles.
    localparam longint CutBound = 2000;

    // The first set of a schedule two to three blocks ahead needs its sample (1,536 samples,
    // 12,300 cycles), the block's publication and a pass. Each further one needs a period more.
    localparam longint FirstSetBound = 30_000;
    localparam longint DrainBound = 30_000;

    `include "top_host.svh"

    // ==========================================================================
    // TRACKS
    // ==========================================================================
    typedef struct {
      int           channel;
      int           band;
      int           generation;
      chandle       model;
      epoch_latch_t latch[longint];  // model latch by epoch sample
      int           latch_mode[longint];
      int           latch_gen[longint];
    } far_track_t;

    far_track_t tracks[$];
    int tracked[int];  // channel to its entry in tracks

    task automatic start_vector_track(int channel);
      far_track_t t;
      chan_cfg_t cfg = random_vector_cfg(StartBlock);
      t.channel = channel;
      t.band = channel / BandChannels;
      stage_channel(cfg);
      commit_channel(channel, CommitStart, t.generation);
      t.model = nen_model_chan_new(channel);
      check(model_chan_start(t.model, cfg) == 0, "model start");
      nen_model_chan_set_generation(t.model, t.generation);
      tracked[channel] = tracks.size();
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
    // CYCLES AND TIMES
    // ==========================================================================
    realtime release_ps;  // rising edge in which the core reset ended

    // Cycle whose values a probe saw at the rising edge at time t
    function automatic longint cycle_at(realtime t);
      return longint'((t - release_ps) / (2.0 * TbHalfPeriod));
    endfunction

    // The time base runs at the nominal rate, so the entry time of a sample presented in cycle m
    // is (m - lag) eighths of a sample. Whether the cycle of the reset's rising edge counts as
    // cycle 0 is open in the time base's numbering, so the lag is taken once, at the first entry
    // time, and must be 4 or 5. Every later entry time must follow it exactly.
    longint time_lag = -1;

    function automatic logic [95:0] entry_time(longint m);
      return 96'(m - time_lag) << 29;
    endfunction

    function automatic longint entered(int b, longint index);
      if (!nen_top_entry_pkg::presented(b, index)) return -1;
      return cycle_at(nen_top_entry_pkg::presented_ps(b, index));
    endfunction

    // ==========================================================================
    // SCHEDULES
    // ==========================================================================
    typedef enum int {
      ScheduleOff,
      ScheduleEarlier,
      ScheduleCrossing,
      ScheduleFar,
      ScheduleLast
    } schedule_kind_e;

    typedef enum int {
      RoundDirect,
      RoundEarlier,
      RoundCrossing
    } round_kind_e;

    typedef struct {
      schedule_kind_e kind;
      int             round;
      longint         first;
      int unsigned    period;
      longint         offset;
    } far_schedule_t;

    far_schedule_t schedules[int];  // by epoch commits up to and including its own
    int unsigned commits;

    task automatic commit_schedule(schedule_kind_e kind, int round, longint first, int unsigned period,
                                   longint offset);
      far_schedule_t s;
      wr(RegEpochFirstLo, first[31:0]);
      wr(RegEpochFirstHi, first[63:32]);
      wr(RegEpochPeriod, period);
      wr(RegEpochBand1Offset, offset[31:0]);
      wr(RegTimeCtrl, (kind == ScheduleOff) ? 32'h0 : 32'h2);
      wr(RegTimeCommit, 32'h8);
      commits++;
      check(commit_ps.size() == commits, $sformatf(
            "%0d epoch commits written, %0d seen at the time base", commits, commit_ps.size()));
      s.kind = kind;
      s.round = round;
      s.first = first;
      s.period = period;
      s.offset = offset;
      schedules[int'(commits)] = s;
    endtask

    function automatic string schedule_name(int schedule);
      string kinds[5] = '{"off", "earlier", "crossing", "far", "last"};
      return $sformatf("round %0d %s schedule (commit %0d)", schedules[schedule].round,
                       kinds[int'(schedules[schedule].kind)], schedule);
    endfunction

    function automatic longint pick_offset();
      return longint'(pick(0, 2 * OffsetMax)) - longint'(OffsetMax);
    endfunction

    // A first index two to three blocks ahead of band 0
    function automatic longint ahead();
      return newest(0) + 2 * BlockSamples + longint'(pick(0, 32'(BlockSamples)));
    endfunction

    // ==========================================================================
    // MEASUREMENT RING AND COUNTERS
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
    endtask

    // No epoch of this scenario may be dropped, and none can complete before it is presented.
    task automatic account();
      read_measurement();
      rd(TrackBlock + RegTrackEpochCompleted, completed);
      rd(TrackBlock + RegTrackEpochDropped, dropped);
      soft_check(dropped == 0, $sformatf("EPOCH_DROPPED %0d, EPOCH_COMPLETED %0d", dropped, completed));
      soft_check(longint'(completed) + longint'(dropped) <= longint'(shown.size()), $sformatf(
                 "EPOCH_COMPLETED %0d and EPOCH_DROPPED %0d, %0d epochs presented", completed, dropped,
                 shown.size()));
    endtask

    // Poll until want epochs have completed, at most bound cycles.
    task automatic wait_completed(int unsigned want, longint bound, string what);
      longint start = longint'(cycle);
      account();
      while (completed < want && longint'(cycle) - start < bound) begin
        repeat (500) @(posedge clk);
        account();
      end
      soft_check(completed >= want, $sformatf(
                 "%s: EPOCH_COMPLETED %0d after %0d cycles, expected %0d", what, completed,
                 longint'(cycle) - start, want));
    endtask

    // Every presented epoch completed and every set in the ring.
    task automatic drain(string what);
      wait_completed(shown.size(), DrainBound, what);
      for (int tries = 0; tries < 8 && ring_records.size() / SetRecords < completed; tries++) begin
        repeat (200) @(posedge clk);
        account();
      end
      soft_check(ring_records.size() == completed * SetRecords, $sformatf(
                 "%s: %0d records in the measurement ring, EPOCH_COMPLETED %0d", what, ring_records.size(),
                 completed));
    endtask

    // ==========================================================================
    // LANE OFFERS
    // ==========================================================================
    int offers_seen;
    int unsigned offers_checked;

    // An epoch reaches a band's lanes only once that band's front end has delivered a sample of
    // the block before the one that holds the band's epoch sample.
    function automatic void check_offers(int round);
      while (offers_seen < nen_top_hold_pkg::events.size()) begin
        nen_top_hold_pkg::hold_event_t ev = nen_top_hold_pkg::events[offers_seen];
        int b = ev.lane / LanesPerBand;
        longint need = (ev.index / BlockSamples - 1) * BlockSamples;
        longint at;
        offers_seen++;
        if (ev.kind != nen_top_hold_pkg::HoldOffer) continue;
        offers_checked++;
        if (need < 0) continue;
        // indices arrive in order, so the first one delivered may already lie past the block
        if (need < nen_top_entry_pkg::first_index[b]) need = nen_top_entry_pkg::first_index[b];
        at = entered(b, need);
        soft_check(at >= 0 && at < cycle_at(ev.time_ps), $sformatf(
                   "round %0d: lane %0d offered epoch %0d at band-%0d index %0d in cycle %0d, its front end delivered index %0d %s",
                   round, ev.lane, ev.number, b, ev.index, cycle_at(ev.time_ps), need,
                   (at < 0) ? string'("later or never") : $sformatf("in cycle %0d", at)));
      end
    endfunction

    // The far epoch at any lane since it was committed
    function automatic void check_far_offers(int round, int schedule, realtime since);
      far_schedule_t plan = schedules[schedule];
      int unsigned seen = 0;
      foreach (nen_top_hold_pkg::events[q]) begin
        nen_top_hold_pkg::hold_event_t ev = nen_top_hold_pkg::events[q];
        int b = ev.lane / LanesPerBand;
        if (ev.time_ps < since || ev.kind != nen_top_hold_pkg::HoldOffer) continue;
        if (ev.index == plan.first + ((b == 1) ? plan.offset : 0)) seen++;
      end
      soft_check(seen == 0, $sformatf(
                 "round %0d: far epoch 0 at %0d / %0d offered to %0d lanes", round, plan.first,
                 plan.first + plan.offset, seen));
    endfunction

    // ==========================================================================
    // PRESENTED EPOCHS
    // ==========================================================================
    // Each schedule presents its epochs in order at its first index plus whole periods. Only the
    // last one presented can be cut. A disabled schedule presents none, the far schedule exactly
    // its epoch 0, cut by the next commit, and the crossing schedule epochs 0 and 1, epoch 1 cut.
    function automatic void check_schedules(int from, int upto);
      for (int j = from; j <= upto; j++) begin
        far_schedule_t plan = schedules[j];
        int found[$];
        string name = schedule_name(j);
        foreach (shown[p]) if (shown[p].schedule == j) found.push_back(p);
        foreach (found[q]) begin
          shown_epoch_t e = shown[found[q]];
          longint want0 = plan.first + longint'(q) * longint'(plan.period);
          soft_check(e.number == longint'(q) && e.index[0] == want0 && e.index[1] == want0 + plan.offset, $sformatf(
                     "%s: epoch %0d presented at %0d / %0d, expected epoch %0d at %0d / %0d", name, e.number,
                     e.index[0], e.index[1], q, want0, want0 + plan.offset));
          soft_check(!e.cut || q == found.size() - 1, $sformatf(
                     "%s: epoch %0d cut, %0d presented after it", name, q, found.size() - 1 - q));
        end
        case (plan.kind)
          ScheduleOff: soft_check(found.size() == 0, $sformatf("%s: %0d epochs presented", name, found.size()));
          ScheduleFar:
          soft_check(found.size() == 1 && shown[found[0]].cut, $sformatf(
                     "%s: %0d epochs presented, the first %s, expected epoch 0 alone and cut by the next commit",
                     name, found.size(), (found.size() > 0 && shown[found[0]].cut) ? string'("cut") : string'("not cut")));
          ScheduleCrossing: begin
            check((plan.first + longint'(plan.period)) >>> 32 != plan.first >>> 32, $sformatf(
                  "%s: epoch 1 does not cross a multiple of 2^32", name));
            soft_check(found.size() == 2 && !shown[found[0]].cut && shown[found[1]].cut, $sformatf(
                       "%s: %0d epochs presented, expected epoch 0 completed and epoch 1 cut by the next commit",
                       name, found.size()));
          end
          default: soft_check(found.size() > 0, $sformatf("%s: no epoch presented", name));
        endcase
      end
    endfunction

    // ==========================================================================
    // RECORD SETS
    // ==========================================================================
    int sets_done;  // sets of the ring already matched
    int shown_done;  // presented epochs before the next set
    int matched[$];  // presented epoch of each set
    int unsigned record_errors;
    int unsigned sets_checked;
    int unsigned cut_sets;
    int unsigned all_cut_sets;
    int unsigned present_latches;
    int unsigned measured_entries;
    int unsigned skews;

    function automatic bit set_is(shown_epoch_t e, record_t head);
      return head[2][127:96] == 32'(e.number) && head[0][127:64] == 64'(e.index[0]) &&
          head[1][63:0] == 64'(e.index[1]);
    endfunction

    // A set whose every entry must be cut: an epoch that no lane may be offered, or one that opened
    // in the cycle of a commit.
    function automatic bit all_cut(shown_epoch_t e);
      schedule_kind_e kind = schedules[e.schedule].kind;
      return e.meeting || kind == ScheduleFar || (kind == ScheduleCrossing && e.number == 1);
    endfunction

    // The new sets of the ring against the presented epochs, in order and without a gap.
    function automatic void match_sets();
      for (int s = sets_done; s * int'(SetRecords) < ring_records.size(); s++) begin
        record_t head = ring_records[s*SetRecords];
        int p = shown_done;
        while (p < shown.size() && !set_is(shown[p], head)) p++;
        if (p == shown.size()) begin
          soft_check(1'b0, $sformatf("set %0d (epoch %0d at %0d / %0d) is no epoch presented after the set before",
                                     s, head[2][127:96], head[0][127:64], head[1][63:0]));
          matched.push_back(-1);
          continue;
        end
        for (int q = shown_done; q < p; q++)
          soft_check(1'b0, $sformatf("%s: epoch %0d at %0d / %0d missing from the measurement ring",
                                     schedule_name(shown[q].schedule), shown[q].number, shown[q].index[0],
                                     shown[q].index[1]));
        matched.push_back(p);
        shown_done = p + 1;
      end
      sets_done = matched.size();
    endfunction

    function automatic void check_set(int s, int p);
      shown_epoch_t e = shown[p];
      chandle h = nen_model_epoch_new(int'(e.number), e.index[0], e.index[1]);
      record_t head = ring_records[s*SetRecords];
      bit cut_all = all_cut(e);
      longint opened = cycle_at(e.opened_ps);
      longint next_commit = (e.schedule < commit_ps.size()) ? cycle_at(commit_ps[e.schedule]) : Unbounded;
      longint at_cycle[Bands];
      logic [95:0] at[Bands];
      bit measured[Bands];
      bit skew_known;
      int unsigned errors_before = record_errors;
      string where = $sformatf("%s epoch %0d at %0d / %0d%s", schedule_name(e.schedule), e.number, e.index[0],
                               e.index[1], e.cut ? string'(", cut") : string'(""));

      sets_checked++;
      if (e.cut) cut_sets++;
      if (cut_all) all_cut_sets++;
      nen_model_epoch_channels(h, Channels);
      nen_model_epoch_absence(h, 0, 0, int'(e.cut));

      // ENTRIES
      // A running channel is present and every other one disabled. A cut epoch may also hold cut
      // entries, and an epoch that no lane took holds nothing else.
      for (int c = 0; c < int'(Channels); c++) begin
        record_t r = ring_records[s*SetRecords+1+c];
        int kind = int'(r[0][50:48]);
        bit running = tracked.exists(c);
        int want = running ? int'(EntryPresent) : int'(EntryDisabled);
        soft_check(r[0][7:0] == 8'h03 && int'(r[0][15:8]) == c, $sformatf(
                   "%s: record %0d has type %h channel %0d", where, c + 1, r[0][7:0], r[0][15:8]));
        if (cut_all)
          soft_check(kind == int'(EntryCut), $sformatf("%s: channel %0d has entry %0d, expected cut", where, c,
                                                      kind));
        else
          soft_check(kind == want || (e.cut && kind == int'(EntryCut)), $sformatf(
                     "%s: channel %0d has entry %0d, expected %0d%s", where, c, kind, want,
                     e.cut ? string'(" or cut") : string'("")));
        if (cut_all || (e.cut && kind == int'(EntryCut))) continue;
        if (running) begin
          int k = tracked[c];
          longint index = e.index[tracks[k].band];
          epoch_latch_t l = tracks[k].latch[index];
          int flags = 32'({
            l.flags.band_gen, 3'b0, l.flags.blanked, l.flags.overrun, l.flags.overflow, l.flags.gap, l.flags.valid
          });
          nen_model_epoch_entry(h, c, int'(EntryPresent), 0, tracks[k].latch_gen[index],
                                tracks[k].latch_mode[index], flags, longint'(l.code_frac), int'(l.code_chip),
                                int'(l.code_epoch), int'(l.carr_phase), int'(l.carr_whole), int'(l.dump_count));
          present_latches++;
        end else begin
          nen_model_epoch_entry(h, c, int'(EntryDisabled), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end
      end

      // ENTRY TIMES
      // The sample of band b leaves its front end in cycle m. It is measured when m falls at least
      // two cycles after the epoch opened and three before the next commit, and it is not when it
      // falls outside both by more than two. In between either outcome is taken.
      for (int b = 0; b < Bands; b++) begin
        bit seen = head[0][50+b];
        longint m = entered(b, e.index[b]);
        bit damaged = 1'b0;
        at_cycle[b] = m;
        at[b] = '0;
        if (m < 0 || m + 2 < opened || m > next_commit + 1) begin
          soft_check(!seen, $sformatf("%s: band %0d entry time measured, its sample %s", where, b,
                                      (m < 0) ? string'("not delivered") : $sformatf("delivered in cycle %0d", m)));
          measured[b] = 1'b0;
        end else if (m >= opened + 2 && m + 3 <= next_commit) begin
          soft_check(seen, $sformatf("%s: band %0d entry time not measured, its sample delivered in cycle %0d",
                                     where, b, m));
          measured[b] = 1'b1;
        end else begin
          measured[b] = seen;
        end
        if (measured[b]) begin
          logic [95:0] got = head[2+b][95:0];
          if (time_lag < 0 && seen) begin
            time_lag = m - longint'(got >> 29);
            soft_check(got[28:0] == 0 && (time_lag == 4 || time_lag == 5), $sformatf(
                       "%s: band %0d entry time %h for a sample delivered in cycle %0d", where, b, got, m));
          end
          at[b] = entry_time(m);
          damaged = nen_top_entry_pkg::damaged(b, e.index[b]);
          measured_entries++;
        end
        nen_model_epoch_time(h, b, int'(measured[b]), int'(damaged), longint'(at[b][95:32]), int'(at[b][31:0]));
      end

      // SKEW
      // It follows the later entry by a cycle, and a commit close to it may forget it.
      if (measured[0] && measured[1]) begin
        longint later = (at_cycle[0] > at_cycle[1]) ? at_cycle[0] : at_cycle[1];
        if (later + 4 <= next_commit) begin
          soft_check(head[0][52], $sformatf("%s: skew not measured", where));
          skew_known = 1'b1;
        end else begin
          skew_known = head[0][52];
        end
      end else begin
        soft_check(!head[0][52], $sformatf("%s: skew measured without both entry times", where));
        skew_known = 1'b0;
      end
      if (skew_known) skews++;
      nen_model_epoch_skew(h, int'(skew_known), longint'(64'(at[1] - at[0])));

      // RECORDS
      for (int r = 0; r < int'(SetRecords); r++) begin
        record_t rec = ring_records[s*SetRecords+r];
        for (int beat = 0; beat < RecordBeats; beat++) begin
          logic [127:0] want = model_beat(h, r, beat);
          logic [127:0] mask = '1;
          if (beat == 0) mask[31:16] = '0;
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

    // Match the sets that arrived, run the channel models to their latches and check each set.
    task automatic check_sets();
      int first_set = sets_done;
      for (int b = 0; b < Bands; b++) begin
        longint block;
        published(b, block);
        feed(b, (block + 1) * BlockSamples);
      end
      match_sets();
      foreach (tracks[k]) begin
        longint samples[$];
        for (int s = first_set; s < matched.size(); s++) begin
          int kind;
          if (matched[s] < 0 || all_cut(shown[matched[s]])) continue;
          kind = int'(ring_records[s*SetRecords+1+tracks[k].channel][0][50:48]);
          if (!shown[matched[s]].cut || kind != int'(EntryCut))
            samples.push_back(shown[matched[s]].index[tracks[k].band]);
        end
        model_latches(k, samples);
      end
      for (int s = first_set; s < matched.size(); s++) if (matched[s] >= 0) check_set(s, matched[s]);
    endtask

    // ==========================================================================
    // ROUNDS
    // ==========================================================================
    int unsigned round_kinds[3];
    string round_names[3] = '{"direct", "after an earlier schedule", "crossing 2^32"};
    longint last_epochs;  // epochs of the last schedules within their spans

    task automatic run_round(int round, round_kind_e kind);
      int unsigned first_commit = commits + 1;
      int unsigned presented;
      int unsigned far_schedule;
      longint first;
      longint offset;
      longint far_lo;
      realtime far_ps;
      longint span_start;
      longint span_newest;
      longint end_newest;
      longint last_index[Bands];
      int unsigned in_span;
      bit cut_seen = 1'b0;
      real rate;

      round_kinds[int'(kind)]++;
      case (kind)
        // EARLIER SCHEDULE
        RoundEarlier: begin
          int unsigned sets = pick(1, 2);
          presented = shown.size();
          first = ahead();
          offset = pick_offset();
          commit_schedule(ScheduleEarlier, round, first, RunPeriod, offset);
          wait_completed(presented + sets, FirstSetBound + (longint'(sets) - 1) * longint'(RunPeriod) * 8,
                         $sformatf("round %0d earlier schedule", round));
          commit_schedule(ScheduleOff, round, first, RunPeriod, offset);
          drain($sformatf("round %0d earlier schedule off", round));
        end

        // CROSSING SCHEDULE
        // Epoch 0 is latched as usual. The advance to epoch 1 carries into the high word, and epoch
        // 1 stays presented, held from every lane, until the far schedule's commit cuts it.
        RoundCrossing: begin
          int unsigned period = 32'(64'h1_0000_0000 - longint'(pick(CrossingBackMin, CrossingBackMax)));
          presented = shown.size();
          first = ahead();
          offset = pick_offset();
          commit_schedule(ScheduleCrossing, round, first, period, offset);
          wait_completed(presented + 1, FirstSetBound, $sformatf("round %0d crossing schedule", round));
          repeat (pick(500, 3000)) @(posedge clk);
          soft_check(shown.size() == presented + 2, $sformatf(
                     "round %0d crossing schedule: %0d epochs presented, epoch 1 expected", round,
                     shown.size() - presented));
        end
        default: ;
      endcase

      // FAR SCHEDULE
      far_lo = newest(0) - longint'(pick(1, FarBehindMax));
      first = {32'(pick(1, 3)), 32'(far_lo)};
      offset = pick_offset();
      far_ps = $realtime;
      commit_schedule(ScheduleFar, round, first, pick(FarPeriodMin, FarPeriodMax), offset);
      far_schedule = commits;
      repeat (pick(FarWaitMin, FarWaitMax)) @(posedge clk);
      check_far_offers(round, far_schedule, far_ps);
      check_offers(round);
      account();

      // LAST SCHEDULE
      // Every epoch presented so far must complete, the far one by the cut of this commit.
      presented = shown.size();
      first = ahead();
      offset = pick_offset();
      commit_schedule(ScheduleLast, round, first, RunPeriod, offset);
      span_start = longint'(cycle);
      span_newest = newest(0);
      rate = CorePeriodPs / u_rf0.period_ps();
      end_newest = span_newest + longint'($floor(real'(LastCycles) * rate));
      in_span = (end_newest >= first) ? int'((end_newest - first) / longint'(RunPeriod)) + 1 : 0;
      check(in_span >= 4, $sformatf("%0d epochs of the last schedule in its span", in_span));
      last_epochs += longint'(in_span);
      while (longint'(cycle) < span_start + LastCycles) begin
        int unsigned due = 0;
        repeat (int'(PollCycles)) @(posedge clk);
        for (longint k = 0; k < 64; k++) begin
          longint index0 = first + k * longint'(RunPeriod);
          if (index0 + DueLag <= newest(0) && index0 + offset + DueLag <= newest(1)) due++;
        end
        account();
        if (!cut_seen && longint'(cycle) >= span_start + CutBound) begin
          cut_seen = 1'b1;
          soft_check(completed >= presented, $sformatf(
                     "round %0d: %0d epochs presented before the last schedule, EPOCH_COMPLETED %0d %0d cycles after its commit",
                     round, presented, completed, longint'(cycle) - span_start));
        end
        soft_check(completed >= presented + due, $sformatf(
                   "round %0d last schedule: %0d epochs due at band-0 index %0d, EPOCH_COMPLETED %0d, %0d expected",
                   round, due, newest(0), completed, presented + due));
      end

      // every epoch of the span due, then complete
      last_index[0] = first + (longint'(in_span) - 1) * longint'(RunPeriod);
      last_index[1] = last_index[0] + offset;
      for (int b = 0; b < Bands; b++) wait_band_index(b, last_index[b] + DueLag + 1);
      account();
      soft_check(completed >= presented + in_span, $sformatf(
                 "round %0d last schedule: %0d epochs in the span of %0d cycles, EPOCH_COMPLETED %0d, %0d expected",
                 round, in_span, LastCycles, completed, presented + in_span));

      // SCHEDULE OFF
      commit_schedule(ScheduleOff, round, first, RunPeriod, offset);
      drain($sformatf("round %0d last schedule off", round));
      check_offers(round);
      check_schedules(first_commit, commits);
      check_sets();
      $display("[cycle %0d] round %0d (%s) done: %0d epochs presented, %0d sets, EPOCH_COMPLETED %0d, EPOCH_DROPPED %0d",
               cycle, round, round_names[int'(kind)], shown.size(), matched.size(), completed, dropped);
    endtask

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_epoch_far();
      logic [31:0] data;
      int rounds = Rounds;
      int unsigned seed;

      void'($value$plusargs("far_rounds=%d", rounds));
      if ($value$plusargs("far_seed=%d", seed)) rand_state = seed * 32'h9e3779b9 + 32'h1;
      watchdog_cycles = 200_000 + longint'(rounds) * 180_000;
      nen_top_commit_pkg::enabled = 1'b1;
      nen_top_hold_pkg::enabled = 1'b1;
      nen_top_entry_pkg::enabled = 1'b1;
      short_code_bands(100.0, -100.0, 61);
      for (int b = 0; b < Bands; b++) begin
        fe_cfg[b] = '0;
        fe_cfg[b].gain = 8'd32;
      end
      model_init();
      #1ps rst_n = 1'b0;
      repeat (20) @(posedge clk);
      rst_n = 1'b1;
      release_ps = $realtime;
      repeat (200) @(posedge clk);
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      start_vector_track(fold_channel(0));
      start_vector_track(fold_channel(13));
      start_vector_track(fold_channel(36));
      start_vector_track(fold_channel(49));
      check(tracked.size() == 4, "four distinct channels");
      bands_up();
      ring_setup(1, RingLog2);
      wait_band_index(0, FirstRoundIndex);
      $display("[cycle %0d] channels %0d, %0d, %0d and %0d running, %0d rounds", cycle, tracks[0].channel,
               tracks[1].channel, tracks[2].channel, tracks[3].channel, rounds);

      for (int round = 0; round < rounds; round++) begin
        round_kind_e kind = (round == 0) ? RoundDirect : (round == 1) ? RoundCrossing :
            (round == 2) ? RoundEarlier : round_kind_e'(pick(0, 2));
        run_round(round, kind);
        if (soft_failures > 0) begin
          $display("[cycle %0d] stopped after round %0d", cycle, round);
          break;
        end
      end

      // END OF RUN
      check(nen_top_entry_pkg::order_errors == 0, "the entry timer saw a sample index out of order");
      check(probe_errors == 0, "a commit met a presented epoch that the probe had not seen open");
      check(ring_records.size() % SetRecords == 0, $sformatf(
            "%0d records in the measurement ring, not whole sets of %0d", ring_records.size(), SetRecords));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("measurement ring dropped %0d records", data));
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data[1:0] == 2'b00, $sformatf("epoch bands %b with no band reset", data[1:0]));
      for (int b = 0; b < Bands; b++) check_band_clean(b);

      $display("rounds: %0d direct, %0d after an earlier schedule, %0d crossing 2^32; %0d epoch commits",
               round_kinds[RoundDirect], round_kinds[RoundEarlier], round_kinds[RoundCrossing], commits);
      $display("%0d epochs presented, %0d sets checked (%0d cut, %0d with every entry cut), %0d epochs of last schedules in their spans",
               shown.size(), sets_checked, cut_sets, all_cut_sets, last_epochs);
      $display("EPOCH_COMPLETED %0d, EPOCH_DROPPED %0d, %0d present latches, %0d entry times (lag %0d cycles), %0d skews, %0d lane offers",
               completed, dropped, present_latches, measured_entries, time_lag, skews, offers_checked);
      check(record_errors == 0 || soft_failures > 0, "record differences not counted");
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioEpochFar);
      run_epoch_far();
      finish_scenario();
    end
  end
