  // PORT PROBES
  bind nen_lane nen_top_loss_lane_probe #(
      .LANE(LANE)
  ) u_loss_probe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_i      (dispatch_i),
      .done_valid_o    (done_valid_o),
      .done_o          (done_o),
      .latch_valid_o   (latch_valid_o),
      .latch_ready_i   (latch_ready_i),
      .latch_o         (latch_o),
      .time_lost_i     (time_lost_i)
  );

  bind nen_epoch nen_top_loss_epoch_probe #(
      .LANES(Lanes),
      .BANDS(Bands)
  ) u_loss_epoch_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .latch_valid_i(latch_valid_i),
      .latch_ready_o(latch_ready_o),
      .latch_i      (latch_i),
      .time_lost_i  (time_lost_i)
  );

  // A BAND RESET WHILE A PASS THAT HOLDS AN EPOCH SAMPLE IS IN FLIGHT
  if (1) begin : g_epoch_loss
    import nen_model_epoch_dpi::*;
    import nen_top_loss_pkg::*;

    localparam longint LossWatchdog = 1_200_000;
    localparam int LanesPerBand = CFG.lanes_per_band;
    localparam int LaneContexts = CFG.contexts_per_lane;
    localparam int ContextsUsed = 2;  // contexts 0 and 1 of every lane
    localparam longint StartBlock = 4;
    localparam longint GroupPeriod = 64'd1 << 30;  // epoch 1 of a group is never reached, only cut
    localparam int Trials = 20;

    // The band reset is placed against the target pass, the first pass of the band's first lane
    // over the block of the epoch sample. Its delay from that pass's dispatch is the predicted
    // exit of the pass's latch from the lane plus the step below, so negative steps put the loss
    // before the pass reaches the sample and positive ones after the gatherer has taken the
    // latch. The latch spends one cycle between the lane and the gatherer, and the band's three
    // lanes run their passes a cycle apart, so the small steps also land the loss in that cycle.
    localparam int Steps[Trials] = '{
        -120, 60, -40, 20, -3, -2, -1, 0, 1, 2, 3, 4, -2, -1, 0, 1, 2, 3, -80, 100
    };
    localparam int SampleOffsets[3] = '{301, 160, 420};  // epoch sample within its block
    localparam int LossHeld = 200;  // core cycles the band reset is held

    // every record compare happens before the test stops, so one run shows all differences
    localparam int ShowLimit = 40;

    `include "top_host.svh"

    // ==========================================================================
    // TRACKS
    // ==========================================================================
    typedef struct {
      int           channel;
      int           band;
      int           era;
      chan_cfg_t    cfg;
      int           generation;
      chandle       model;
      chandle       ring;
      longint       start_index;
      longint       end_index;   // band index from which the track no longer latches
      longint       latch_index[$];
      epoch_latch_t latch[$];
      int           latch_mode[$];
      int           latch_gen[$];
    } loss_track_t;

    loss_track_t tracks[$];
    int era[Bands];
    longint time_zero;

    function automatic bit used_channel(int channel);
      return (channel % LaneContexts) < ContextsUsed;
    endfunction

    task automatic start_band(int b, longint start_block);
      for (int c = b * BandChannels; c < (b + 1) * BandChannels; c++) begin
        loss_track_t t;
        if (!used_channel(c)) continue;
        t.channel = c;
        t.band = b;
        t.era = era[b];
        t.cfg = random_vector_cfg(start_block);
        t.start_index = start_block * 512;
        t.end_index = 64'h7fff_ffff_ffff_ffff;
        t.ring = ring_model[b];
        stage_channel(t.cfg);
        commit_channel(c, CommitStart, t.generation);
        t.model = nen_model_chan_new(c);
        check(model_chan_start(t.model, t.cfg) == 0, "model start");
        nen_model_chan_set_generation(t.model, t.generation);
        tracks.push_back(t);
      end
    endtask

    // Runs a track's model to sample upto, dropping its dumps, which this test does not compare.
    function automatic void run_track(int k, longint upto);
      dump_t d;
      epoch_latch_t l;
      int r = nen_model_chan_run(tracks[k].model, tracks[k].ring, upto);
      check(r >= 0 && r != RunWait, $sformatf("channel %0d: model run gave %0d", tracks[k].channel, r));
      while (model_dump_pop(tracks[k].model, d)) begin
      end
      while (model_latch_pop(tracks[k].model, l)) begin
        tracks[k].latch.push_back(l);
        tracks[k].latch_index.push_back(longint'(l.index));
      end
    endfunction

    // The model latches an epoch sample and is read at the sample after it, where the mode and
    // generation in force at the epoch sample stand.
    function automatic void model_latch(int k, longint index, int number);
      int held = tracks[k].latch.size();
      check(nen_model_chan_epoch(tracks[k].model, index, number) == 0, "model epoch");
      run_track(k, index + 1);
      check(tracks[k].latch.size() == held + 1, $sformatf(
            "channel %0d: no model latch at %0d", tracks[k].channel, index));
      tracks[k].latch_mode.push_back(int'(nen_model_state_field(tracks[k].model, StateMode)));
      tracks[k].latch_gen.push_back(int'(nen_model_state_field(tracks[k].model, StateGeneration)));
    endfunction

    // the track of a channel that covers band index I of band era e, or -1
    function automatic int track_at(int channel, int e, longint index);
      foreach (tracks[k]) begin
        if (tracks[k].channel == channel && tracks[k].era == e && tracks[k].start_index <= index &&
            index < tracks[k].end_index)
          return k;
      end
      return -1;
    endfunction

    // ==========================================================================
    // EPOCH SAMPLE ARRIVAL
    // ==========================================================================
    // Core cycle of the sample clock edge that captured the watched index of each band.
    longint watch_index[Bands] = '{-1, -1};
    longint watch_cycle[Bands] = '{-1, -1};

    for (genvar b = 0; b < Bands; b++) begin : g_watch
      initial begin
        wait (scenario == ScenarioEpochLoss);
        forever begin
          longint index;
          @(posedge sample_clk[b]);
          // the driver advances its index at this edge, so the sample captured here is one behind
          #1ps;
          index = ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
          if (index == watch_index[b] && watch_cycle[b] < 0) watch_cycle[b] = cycle;
        end
      end
    end

    // time base value in 2^-32 sample at core cycle m, nominal rate and no steering
    function automatic logic [95:0] time_base(longint m);
      longint ticks = m - time_zero - 4;
      if (ticks < 0) ticks = 0;
      return 96'(ticks) << 29;
    endfunction

    // An entry time must lie between the capture edge of its sample and a bound on the crossing and
    // front-end latency, since the exact cycle is internal to the block.
    localparam longint EntryLatencyMax = 400;

    // ==========================================================================
    // TRIALS AND SETS
    // ==========================================================================
    typedef struct {
      int      band;
      int      offset;        // epoch sample within its block
      longint  block;         // block of the epoch sample
      longint  index;         // epoch sample of the band
      int      step;
      longint  predicted;     // cycles from the target dispatch to the latch leaving the lane
      longint  delay;         // cycles from the target dispatch to the loss at the lane
      realtime dispatch_ps;   // target pass accepted by the lane
      realtime assert_ps;     // sample_rst_ni low
      realtime lane_lost_ps;  // time loss at the band's lanes
      realtime taken_lost_ps; // time loss at the gatherer
      int      first_event;   // probe events of the trial start here
    } trial_t;

    typedef struct {
      int     group;
      int     number;
      longint index[Bands];
      int     band_era[Bands];
      bit     lost[Bands];
      bit     cut;
      longint arrival[Bands];  // capture cycle of the epoch sample, -1 when it never came
      int     trial;           // trial whose band reset this set takes, or -1
    } loss_set_t;

    trial_t trials[$];
    loss_set_t sets[$];
    int unsigned sets_checked;
    longint ring_offset;

    int unsigned class_count[string];
    int unsigned flight_count[string];  // passes in flight by where the loss fell
    int unsigned kind_count[int];
    int unsigned record_errors;
    int unsigned present_latches;

    function automatic void tally(string key);
      class_count[key] = class_count.exists(key) ? class_count[key] + 1 : 1;
    endfunction

    // first event of a kind at or after position from that matches, or -1
    function automatic int find_event(int from, loss_kind_e kind, int lane, int ctx, int entry,
                                      longint number, longint index);
      for (int i = from; i < events.size(); i++) begin
        if (events[i].kind != kind) continue;
        if (lane >= 0 && events[i].lane != lane) continue;
        if (ctx >= 0 && events[i].ctx != ctx) continue;
        if (entry >= 0 && events[i].entry != entry) continue;
        if (kind inside {LossLaneEntry, LossTakenEntry} &&
            (events[i].number != number || events[i].index != index))
          continue;
        return i;
      end
      return -1;
    endfunction

    // ==========================================================================
    // PASS TIMING
    // ==========================================================================
    // Cycles from a pass's dispatch to its latch leaving the lane, less half the sample offset,
    // as seen at the lane ports. Every latch the test sees refines it.
    longint latch_lag = -1;
    longint loss_latency = 3;  // from sample_rst_ni low to the time loss at the lanes

    function automatic void learn_lag(int from, int lane, longint number, longint index,
                                      int offset);
      int d = -1;
      int e;
      longint lag;
      for (int i = from; i < events.size() && d < 0; i++) begin
        if (events[i].kind == LossDispatch && events[i].lane == lane && events[i].block == index / 512)
          d = i;
      end
      if (d < 0) return;
      e = find_event(d, LossLaneEntry, lane, LaneContexts * lane + events[d].ctx, int'(LatchPresent), number,
                     index);
      if (e < 0) return;
      lag = cycle_of(events[e].time_ps) - cycle_of(events[d].time_ps) - offset / 2;
      if (latch_lag != lag)
        $display("[cycle %0d] lane %0d: latch at offset %0d left %0d cycles after the dispatch", cycle,
                 lane, offset, lag + offset / 2);
      latch_lag = lag;
    endfunction

    // ==========================================================================
    // SCHEDULE
    // ==========================================================================
    task automatic epoch_commit_group(longint first, longint offset);
      wr(RegEpochFirstLo, first[31:0]);
      wr(RegEpochFirstHi, first[63:32]);
      wr(RegEpochPeriod, 32'(GroupPeriod));
      wr(RegEpochBand1Offset, offset[31:0]);
      wr(RegTimeCtrl, 32'h2);
      wr(RegTimeCommit, 32'h8);
    endtask

    function automatic longint rf_index(int b);
      return (b == 0) ? u_rf0.index : u_rf1.index;
    endfunction

    // A new group whose epoch 0 falls at offset s of block B of band b and, for the other band, two
    // blocks later in time. The commit cuts epoch 1 of the previous group.
    task automatic new_group(int group, int b, longint block, int offset, int trial);
      loss_set_t s;
      longint index[Bands];
      longint other_block;
      longint other_pub;
      int o = 1 - b;
      index[b] = block * 512 + offset;
      index[o] = rf_index(o) + (index[b] - rf_index(b)) + 2 * 512 + longint'(pick(0, 400));
      other_block = index[o] / 512;
      published(o, other_pub);
      check(other_block >= other_pub + 2, $sformatf(
            "band %0d epoch sample %0d with block %0d published", o, index[o], other_pub));
      for (int c = 0; c < Channels; c++) begin
        int bb = c / BandChannels;
        if (used_channel(c))
          check(track_at(c, era[bb], index[bb]) >= 0, $sformatf(
                "channel %0d not running at its epoch sample %0d", c, index[bb]));
      end

      if (sets.size() > 0) begin
        s = sets[$];
        s.number = 1;
        for (int bb = 0; bb < Bands; bb++) begin
          s.index[bb] = s.index[bb] + GroupPeriod;
          s.arrival[bb] = -1;
        end
        s.cut = 1'b1;
        s.trial = -1;
        sets.push_back(s);
      end

      for (int bb = 0; bb < Bands; bb++) begin
        watch_index[bb] = index[bb];
        watch_cycle[bb] = -1;
      end
      epoch_commit_group(index[0], index[1] - index[0]);

      s.group = group;
      s.number = 0;
      s.index = index;
      for (int bb = 0; bb < Bands; bb++) begin
        s.band_era[bb] = era[bb];
        s.lost[bb] = trial >= 0 && bb == b;
        s.arrival[bb] = -1;
      end
      s.cut = 1'b0;
      s.trial = trial;
      sets.push_back(s);
    endtask

    // ==========================================================================
    // EXPECTED ENTRIES
    // ==========================================================================
    function automatic void present_entry(chandle h, int k, longint index);
      int flags;
      foreach (tracks[k].latch_index[j]) begin
        if (tracks[k].latch_index[j] == index) begin
          epoch_latch_t l = tracks[k].latch[j];
          flags = {
            l.flags.band_gen,
            3'b0,
            l.flags.blanked,
            l.flags.overrun,
            l.flags.overflow,
            l.flags.gap,
            l.flags.valid
          };
          nen_model_epoch_entry(h, tracks[k].channel, EntryPresent, 0, tracks[k].latch_gen[j],
                                tracks[k].latch_mode[j], flags, longint'(l.code_frac),
                                int'(l.code_chip), int'(l.code_epoch), int'(l.carr_phase),
                                int'(l.carr_whole), int'(l.dump_count));
          present_latches++;
          return;
        end
      end
      check(1'b0, $sformatf("channel %0d: no model latch at %0d", tracks[k].channel, index));
    endfunction

    // Entry of a channel of a band whose reset falls in the set. The gatherer keeps an entry taken
    // before the reset strobe and writes band lost for the rest (epoch gatherer chapter, Band
    // reset), so the probe decides which, and the interface rule limits what may be kept: a latch
    // of a running track, or the disabled entry of an unused context. Returns the kind expected.
    function automatic int lost_band_entry(chandle h, int s, int channel);
      trial_t t = trials[sets[s].trial];
      int b = channel / BandChannels;
      int e = find_event(t.first_event, LossTakenEntry, -1, channel, -1, sets[s].number,
                         sets[s].index[b]);
      int k = track_at(channel, sets[s].band_era[b], sets[s].index[b]);
      int kind;
      if (e < 0 || events[e].time_ps >= t.taken_lost_ps) return EntryBandLost;
      kind = events[e].entry;
      soft_check((k >= 0) ? kind == int'(LatchPresent) : kind == int'(LatchDisabled), $sformatf(
                 "group %0d: channel %0d entry of kind %0d taken before the band reset", sets[s].group,
                 channel, kind));
      if (kind == int'(LatchPresent) && k >= 0) present_entry(h, k, sets[s].index[b]);
      else nen_model_epoch_entry(h, channel, kind, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      return kind;
    endfunction

    // Every set that has left by now, in order, against the model.
    task automatic check_new_sets();
      logic [31:0] wr_ptr;
      longint ring_bytes = longint'(1) << ring_log2[1];
      rd(ring_reg(1, RegRingWrPtr), wr_ptr);
      // the ring never wraps in this test, so the write pointer counts every record written
      check(ring_offset <= longint'(wr_ptr) && longint'(wr_ptr) + 64 * 73 < ring_bytes, $sformatf(
            "measurement ring write pointer %0d, %0d bytes read", wr_ptr, ring_offset));
      while (sets_checked < sets.size() && ring_offset + 64 * 73 <= longint'(wr_ptr)) begin
        int s = sets_checked;
        chandle h = nen_model_epoch_new(sets[s].number, sets[s].index[0], sets[s].index[1]);
        bit measured[Bands];
        logic [95:0] at[Bands];
        int unsigned errors_before = record_errors;
        nen_model_epoch_absence(h, int'(sets[s].lost[0]), int'(sets[s].lost[1]), int'(sets[s].cut));
        for (int c = 0; c < Channels; c++) begin
          int b = c / BandChannels;
          int k;
          if (sets[s].cut) continue;
          if (sets[s].lost[b]) begin
            void'(lost_band_entry(h, s, c));
            continue;
          end
          k = track_at(c, sets[s].band_era[b], sets[s].index[b]);
          if (k >= 0) present_entry(h, k, sets[s].index[b]);
          else nen_model_epoch_entry(h, c, EntryDisabled, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end
        for (int b = 0; b < Bands; b++) begin
          measured[b] = sets[s].arrival[b] >= 0;
          nen_model_epoch_time(h, b, int'(measured[b]), 0, 0, 0);
        end
        nen_model_epoch_skew(h, int'(measured[0] && measured[1]), 0);

        for (int r = 0; r < 73; r++) begin
          record_t rec;
          for (int beat = 0; beat < RecordBeats; beat++)
          rec[beat] = u_mem.read_beat(RingBase[1] + ring_offset % ring_bytes + 16 * beat);
          check(rec[0][31:16] == 16'(ring_seq[1]), $sformatf(
                "measurement ring record at %0d has sequence %0d, expected %0d", ring_offset,
                rec[0][31:16], ring_seq[1]));
          ring_seq[1]++;

          // one record per channel, in channel order, of this epoch
          if (r == 0) begin
            check(rec[0][7:0] == 8'h02 && rec[2][127:96] == 32'(sets[s].number), $sformatf(
                  "group %0d epoch %0d: record %h opens the set", sets[s].group, sets[s].number,
                  rec[0]));
          end else begin
            check(rec[0][7:0] == 8'h03 && int'(rec[0][15:8]) == r - 1 &&
                  rec[1][127:96] == 32'(sets[s].number), $sformatf(
                  "group %0d epoch %0d: record %0d is %h, channel %0d of epoch %0d", sets[s].group,
                  sets[s].number, r, rec[0][7:0], rec[0][15:8], rec[1][127:96]));
            kind_count[int'(rec[0][50:48])]++;
          end

          // A reset band is absent and the set invalid. Each of its channels has band lost, or
          // what it sent before the reset: a latch of a running track or a disabled entry.
          if (sets[s].trial >= 0) begin
            int b = trials[sets[s].trial].band;
            if (r == 0) begin
              soft_check(rec[0][48+b] && !rec[0][32], $sformatf(
                         "group %0d: epoch record %h, band %0d not absent or the set valid", sets[s].group,
                         rec[0], b));
            end else if ((r - 1) / BandChannels == b) begin
              int kind = int'(rec[0][50:48]);
              bit running = used_channel(r - 1);
              soft_check(kind == int'(EntryBandLost) || kind == (running ? int'(EntryPresent) : int'(EntryDisabled)),
                         $sformatf("group %0d: channel %0d of the reset band has entry %0d", sets[s].group,
                                   r - 1, kind));
            end
          end

          for (int beat = 0; beat < RecordBeats; beat++) begin
            logic [127:0] want = model_beat(h, r, beat);
            logic [127:0] mask = '1;
            if (beat == 0) mask[31:16] = '0;
            if (r == 0 && beat == 1) mask[127:64] = '0;
            if (r == 0 && beat >= 2) mask[95:0] = '0;
            if ((rec[beat] & mask) != (want & mask)) begin
              if (record_errors < ShowLimit)
                $display("group %0d epoch %0d record %0d beat %0d: %h, model %h (differs in %h)",
                         sets[s].group, sets[s].number, r, beat, rec[beat], want,
                         (rec[beat] ^ want) & mask);
              record_errors++;
            end
            checks++;
          end

          // entry times and skew, within the crossing latency of the capture edge
          if (r == 0) begin
            at[0] = rec[2][95:0];
            at[1] = rec[3][95:0];
            for (int b = 0; b < Bands; b++) begin
              if (measured[b]) begin
                longint m = sets[s].arrival[b];
                soft_check(at[b] >= time_base(m - 2) && at[b] <= time_base(m + EntryLatencyMax),
                           $sformatf("group %0d epoch %0d band %0d: entry time %h, sample captured at time %h",
                                     sets[s].group, sets[s].number, b, at[b], time_base(m)));
              end
            end
            if (measured[0] && measured[1])
              soft_check(rec[1][127:64] == 64'(at[1] - at[0]), $sformatf(
                         "group %0d epoch %0d: skew %h, entry times differ by %h", sets[s].group,
                         sets[s].number, rec[1][127:64], 64'(at[1] - at[0])));
          end
          ring_offset += 64;
        end
        if (record_errors != errors_before)
          soft_check(1'b0, $sformatf("group %0d epoch %0d at %0d / %0d: %0d record beats differ from the model",
                                     sets[s].group, sets[s].number, sets[s].index[0], sets[s].index[1],
                                     record_errors - errors_before));
        nen_model_epoch_free(h);
        sets_checked++;
      end
      wr(ring_reg(1, RegRingRdPtr), 32'(ring_offset));
    endtask

    // ==========================================================================
    // ORDER OF LOSS AND LATCH
    // ==========================================================================
    // For each running channel of the reset band: whether its pass over the epoch block was in
    // flight at the loss, and where the loss fell against its latch. The lane ports must show one
    // entry per context for the epoch, except that a pass that runs on after the loss may add its
    // latch behind the context's stopped entry (lane chapter, Epoch latches and Start hold bound).
    bit lane_rules;  // the lane port rules below fail the run, else they are only listed
    int unsigned lane_breaks;

    function automatic void lane_rule(bit ok, string what);
      if (lane_rules) begin
        soft_check(ok, what);
      end else if (!ok) begin
        lane_breaks++;
        $display("[cycle %0d] lane port: %s", cycle, what);
      end
    endfunction

    function automatic void classify(int t, int number);
      trial_t tr = trials[t];
      int b = tr.band;
      longint index = tr.index;
      for (int lane = LanesPerBand * b; lane < LanesPerBand * (b + 1); lane++) begin
        int latches_after = 0;
        for (int ctx = 0; ctx < ContextsUsed; ctx++) begin
          int channel = LaneContexts * lane + ctx;
          int dispatch = -1;
          int done = -1;
          int rank = 0;
          bit in_flight;
          int lane_present = find_event(tr.first_event, LossLaneEntry, lane, channel,
                                        int'(LatchPresent), number, index);
          int lane_stopped = find_event(tr.first_event, LossLaneEntry, lane, channel,
                                        int'(LatchStopped), number, index);
          int taken_present = find_event(tr.first_event, LossTakenEntry, lane, channel,
                                         int'(LatchPresent), number, index);
          int entries = 0;
          int presents = 0;
          string where;
          string key;
          string lane_sent;
          for (int i = tr.first_event; i < events.size(); i++) begin
            if (events[i].lane != lane) continue;
            if (events[i].kind == LossDispatch && events[i].ctx == ctx &&
                events[i].block == index / 512 && events[i].time_ps < tr.lane_lost_ps) begin
              dispatch = i;
            end
            if (events[i].kind == LossDone && events[i].ctx == ctx && dispatch >= 0 && i > dispatch &&
                done < 0)
              done = i;
            if (events[i].kind == LossLaneEntry && events[i].ctx == channel &&
                events[i].number == number && events[i].index == index) begin
              entries++;
              if (events[i].entry == int'(LatchPresent)) presents++;
              if (events[i].entry == int'(LatchPresent) && events[i].time_ps >= tr.lane_lost_ps)
                latches_after++;
            end
          end
          for (int i = tr.first_event; i <= dispatch && dispatch >= 0; i++) begin
            if (events[i].kind == LossDispatch && events[i].lane == lane && events[i].block == index / 512)
              rank++;
          end
          in_flight = dispatch >= 0 && (done < 0 || events[done].time_ps >= tr.lane_lost_ps);

          if (!in_flight) where = (dispatch >= 0) ? "pass over the block done" : "pass not started";
          else if (taken_present >= 0 && events[taken_present].time_ps < tr.taken_lost_ps)
            where = "after the latch";
          else if (lane_present >= 0 && events[lane_present].time_ps < tr.lane_lost_ps)
            where = "in between";
          else where = "before the sample";
          key = in_flight ? $sformatf("in flight (pass %0d of the lane), loss %s", rank, where) :
              where;
          tally(key);
          if (in_flight) flight_count[where] = flight_count.exists(where) ? flight_count[where] + 1 : 1;
          if (lane_present >= 0 && lane_stopped >= 0)
            lane_sent = (lane_stopped < lane_present) ? "stopped, latch" : "latch, stopped";
          else lane_sent = (lane_present >= 0) ? "latch" : (lane_stopped >= 0) ? "stopped" : "none";
          $display("[trial %0d] band %0d lane %0d channel %0d: %s, lane sent %0d (%s), dispatch %0d, latch out %0d, taken %0d, loss %0d",
                   t, b, lane, channel, key, entries, lane_sent,
                   (dispatch >= 0) ? cycle_of(events[dispatch].time_ps) : -1,
                   (lane_present >= 0) ? cycle_of(events[lane_present].time_ps) : -1,
                   (taken_present >= 0) ? cycle_of(events[taken_present].time_ps) : -1,
                   cycle_of(tr.lane_lost_ps));

          // one entry per context, or a stopped entry and the latch of the pass that ran on
          if (lane_present >= 0 && events[lane_present].time_ps < tr.lane_lost_ps) begin
            lane_rule(entries == 1, $sformatf(
                      "trial %0d channel %0d: latch left the lane before the loss, then %0d more entries",
                       t, channel, entries - 1));
          end else if (lane_stopped < 0 && lane_present >= 0 && entries == 1 && in_flight &&
                       cycle_of(events[lane_present].time_ps) - cycle_of(tr.lane_lost_ps) <= 3) begin
            // latched just before the loss, still leaving the lane
            tally("latch alone, leaving the lane up to 3 cycles after the loss");
          end else begin
            lane_rule(lane_stopped >= 0 && entries - presents == 1 && presents <= int'(in_flight),
                      $sformatf(
                       "trial %0d channel %0d (%s): %0d entries at the lane port, %0d of them latches, %0s stopped entry",
                       t, channel, key, entries, presents, (lane_stopped >= 0) ? "a" : "no"));
          end
          if (lane_present >= 0 && lane_stopped >= 0)
            tally((lane_stopped < lane_present) ? "lane sent stopped, then the latch of the pass" :
                                                  "lane sent the latch, then stopped");
        end
        lane_rule(latches_after <= 1, $sformatf(
                  "trial %0d lane %0d: %0d latches left after the loss, the bound allows one", t, lane,
                  latches_after));
      end
    endfunction

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic wait_sets(int unsigned count);
      logic [31:0] data;
      int unsigned polls = 0;
      do begin
        repeat (200) @(posedge clk);
        rd(TrackBlock + RegTrackEpochCompleted, data);
        check(++polls < 400, $sformatf("%0d epoch sets completed, waiting for %0d", data, count));
      end while (data < count);
      check(data == count, $sformatf("%0d epoch sets completed, expected %0d", data, count));
      rd(TrackBlock + RegTrackEpochDropped, data);
      check(data == 0, $sformatf("%0d epochs dropped", data));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("measurement ring dropped %0d records", data));
    endtask

    // the sets of the trial's group have their arrival cycles
    function automatic void note_arrivals();
      for (int b = 0; b < Bands; b++) sets[sets.size()-1].arrival[b] = watch_cycle[b];
    endfunction

    task automatic run_trial(int t);
      trial_t tr;
      loss_event_t target;
      longint pub;
      longint wait_cycles;
      int first_event;
      int b = t % 2;
      int o = 1 - b;
      int lost;
      logic [31:0] data;

      tr.band = b;
      tr.offset = SampleOffsets[t % 3];
      tr.step = Steps[t];
      published(b, pub);
      tr.block = pub + 2;
      tr.index = tr.block * 512 + tr.offset;
      tr.first_event = events.size();
      trials.push_back(tr);
      new_group(t + 1, b, tr.block, tr.offset, t);

      // target pass: the first over the block on the band's first lane
      first_event = tr.first_event;
      forever begin
        int e = find_event(first_event, LossDispatch, LanesPerBand * b, -1, -1, 0, 0);
        if (e >= 0 && events[e].block == tr.block) begin
          target = events[e];
          break;
        end
        if (e >= 0) first_event = e + 1;
        else @(posedge clk);
      end
      tr.dispatch_ps = target.time_ps;
      tr.predicted = latch_lag + tr.offset / 2;
      wait_cycles = tr.predicted + tr.step - loss_latency;
      if (wait_cycles < 1) wait_cycles = 1;
      feed(b, (tr.block + 1) * 512);
      while (cycle_of($realtime) < cycle_of(tr.dispatch_ps) + wait_cycles) @(posedge clk);
      tr.assert_ps = $realtime;
      if (b == 0) u_rf0.rst_no = 1'b0;
      else u_rf1.rst_no = 1'b0;

      // the old tracks of the band latch the epoch in the model
      foreach (tracks[k]) begin
        if (tracks[k].band == b && tracks[k].era == era[b] && tracks[k].end_index > tr.index) begin
          model_latch(k, tr.index, 0);
          tracks[k].end_index = tr.index + 1;
        end
      end

      repeat (LossHeld) @(posedge clk);
      lost = find_event(tr.first_event, LossLaneLost, LanesPerBand * b, -1, -1, 0, 0);
      check(lost >= 0, $sformatf("trial %0d: no time loss at lane %0d", t, LanesPerBand * b));
      tr.lane_lost_ps = events[lost].time_ps;
      lost = find_event(tr.first_event, LossTakenLost, b, -1, -1, 0, 0);
      check(lost >= 0, $sformatf("trial %0d: no time loss at the gatherer", t));
      tr.taken_lost_ps = events[lost].time_ps;
      check(cycle_of(tr.taken_lost_ps) == cycle_of(tr.lane_lost_ps), $sformatf(
            "trial %0d: time loss at the lanes in cycle %0d, at the gatherer in %0d", t,
            cycle_of(tr.lane_lost_ps), cycle_of(tr.taken_lost_ps)));
      tr.delay = cycle_of(tr.lane_lost_ps) - cycle_of(tr.dispatch_ps);
      loss_latency = cycle_of(tr.lane_lost_ps) - cycle_of(tr.assert_ps);
      trials[t] = tr;
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data[1:0] == 2'(1 << b), $sformatf("trial %0d: epoch bands %b with band %0d reset", t,
                                               data[1:0], b));

      // the band back on a new era, and its channels started again
      if (b == 0) u_rf0.release_reset();
      else u_rf1.release_reset();
      era[b]++;
      nen_model_fe_reset(fe_model[b], 1);
      ring_model[b] = nen_model_ring_new();
      repeat (3000) @(posedge clk);
      rd(band_reg(b, RegFeDropped), data);
      fed[b] = longint'(data);
      wait_published(b, pub);
      start_band(b, pub + 2);

      // the other band's latch completes the set
      wait_band_index(o, (sets[$].index[o] / 512 + 2) * 512);
      feed(o, (sets[$].index[o] / 512 + 1) * 512);
      note_arrivals();
      wait_sets(sets.size());
      foreach (tracks[k]) begin
        if (tracks[k].band == o && tracks[k].era == era[o] &&
            track_at(tracks[k].channel, era[o], sets[$].index[o]) == k)
          model_latch(k, sets[$].index[o], 0);
      end
      learn_lag(tr.first_event, LanesPerBand * b, 0, tr.index, tr.offset);
      $display("[cycle %0d] trial %0d: band %0d reset, epoch sample at offset %0d of block %0d, loss %0d cycles after the target dispatch (latch predicted at %0d, step %0d, reset to loss %0d cycles)",
               cycle, t, b, tr.offset, tr.block, tr.delay, tr.predicted, tr.step, loss_latency);
      classify(t, 0);
      check_new_sets();
    endtask

    task automatic run_epoch_loss();
      longint pub;

      watchdog_cycles = LossWatchdog;
      lane_rules = $test$plusargs("lane_rules");
      short_code_bands(100.0, -100.0, 91);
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
      ring_setup(1, 18);
      enabled = 1'b1;
      for (int b = 0; b < Bands; b++) start_band(b, StartBlock);
      bands_up();

      // CALIBRATION
      // A group with no reset shows the pass timing at the lane ports.
      wait_band_index(0, (StartBlock + 2) * 512);
      published(0, pub);
      begin
        int first_event = events.size();
        new_group(0, 0, pub + 2, SampleOffsets[0], -1);
        wait_band_index(1, (sets[$].index[1] / 512 + 2) * 512);
        for (int b = 0; b < Bands; b++) feed(b, (sets[$].index[b] / 512 + 1) * 512);
        note_arrivals();
        wait_sets(1);
        foreach (tracks[k]) model_latch(k, sets[$].index[tracks[k].band], 0);
        learn_lag(first_event, 0, 0, sets[$].index[0], SampleOffsets[0]);
        check(latch_lag >= 0, "no latch of the calibration epoch seen at the lane ports");
        check_new_sets();
      end

      for (int t = 0; t < Trials; t++) run_trial(t);

      // the last group's epoch 1 is cut by a commit that disables the schedule
      begin
        loss_set_t s = sets[$];
        s.number = 1;
        for (int bb = 0; bb < Bands; bb++) begin
          s.index[bb] = s.index[bb] + GroupPeriod;
          s.arrival[bb] = -1;
        end
        s.cut = 1'b1;
        s.trial = -1;
        sets.push_back(s);
        wr(RegTimeCtrl, 32'h0);
        wr(RegTimeCommit, 32'h8);
        wait_sets(sets.size());
        check_new_sets();
      end
      check(sets_checked == sets.size(), $sformatf("%0d of %0d sets checked", sets_checked, sets.size()));

      // RESULTS
      $display("%0d sets, %0d present latches compared, latch records by kind %p", sets_checked,
               present_latches, kind_count);
      foreach (class_count[key]) $display("%0d channels: %s", class_count[key], key);
      check(record_errors == 0 || soft_failures > 0, "record differences not counted");
      foreach (flight_count[where]) $display("passes in flight with the loss %s: %0d", where, flight_count[where]);
      if (!lane_rules) $display("%0d lane port entries outside the lane chapter's rules, checked by +lane_rules", lane_breaks);
      soft_check(flight_count.exists("before the sample"),
                 "no pass in flight with the loss before its epoch sample");
      soft_check(flight_count.exists("in between"),
                 "no pass in flight with the loss between its latch leaving the lane and the gatherer taking it");
      soft_check(flight_count.exists("after the latch"),
                 "no pass in flight with the loss after the gatherer took its latch");
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioEpochLoss);
      run_epoch_loss();
      finish_scenario();
    end
  end
