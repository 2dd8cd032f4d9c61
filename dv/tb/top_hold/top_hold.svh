  // LANE PORT PROBE
  bind nen_lane nen_top_hold_probe #(
      .LANE    (LANE),
      .CONTEXTS(CFG.contexts_per_lane)
  ) u_hold_probe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_valid_i(commit_valid_i),
      .commit_ready_o(commit_ready_o),
      .commit_i      (commit_i),
      .epoch_valid_i (epoch_valid_i),
      .epoch_ready_o (epoch_ready_o),
      .epoch_i       (epoch_i),
      .event_valid_o (event_valid_o),
      .event_o       (event_o)
  );

  bind nen_epoch nen_top_hold_record_probe u_hold_record_probe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i)
  );

  if (1) begin : g_hold
    import nen_model_epoch_dpi::*;
    import nen_top_hold_pkg::*;

    localparam longint WatchdogCycles = 800_000;
    localparam longint Block = 512;
    localparam longint StartBlock = 4;
    localparam longint EpochPeriod = 16 * Block;

    // The first schedule puts epoch 0 at band-0 block 24 and band-1 block 8. Band 1 stays in reset,
    // so its lanes take the epoch at once and the lane with started channels keeps it open.
    localparam longint OldFirst = 24 * Block;
    localparam longint OldOffset = 8 * Block + 100 - OldFirst;
    localparam longint CutBlock = 8;  // band-0 block of the second epoch commit

    // second schedule, band-1 samples about 300 after the band-0 ones once band 1 runs
    localparam longint Band1Block = 14;  // band-0 block at which band 1 leaves reset
    localparam longint NewFirst = 40 * Block;
    localparam longint NewOffset = 300 - Band1Block * Block;
    localparam int unsigned NewEpochs = 4;

    localparam longint DropBlock = 46;  // band-0 blocks of the host's ring reads
    localparam longint DrainBlock = 64;
    localparam longint EndBlock = 78;

    localparam int HoldLane = 3;
    localparam int HoldChannel = 38;
    localparam longint HoldStartBlock = 10;
    localparam int MarkChannel = 47;  // its commit is taken by the lane once the start is granted
    localparam int GrantWaitLimit = 2000;

    // With the record path stalled, channel 38 starts while the cut set cannot leave and channel
    // 39 while the new epoch 0 waits at lane 3. The stalls end at these band-0 blocks.
    localparam int StalledChannel = 39;
    localparam longint FirstStallEnd = 11;
    localparam longint SecondStallEnd = 30;
    localparam int unsigned MeasureLog2 = 13;  // 127 records, room for one set only
    localparam int unsigned SetRecords = 73;
    localparam longint WaitLimit = 20_000;

    // start hold bound of the lane chapter, outside a time loss
    localparam int Contexts = int'(CFG.contexts_per_lane);
    localparam int ShadowSlots = int'(CFG.shadow_slots);
    localparam int StartHoldLimit = 2 + Contexts * (3 + ShadowSlots) + 3 * (9 + ShadowSlots) + ShadowSlots;

    // An entry time must lie between the capture edge of its sample and a bound on the crossing
    // and front-end latency, since the exact cycle is internal to the block.
    localparam longint EntryLatencyMax = 400;

    `include "top_host.svh"

    // ==========================================================================
    // ARRIVAL OF EPOCH SAMPLES
    // ==========================================================================
    bit     watched[longint];
    longint arrival[longint];  // core cycle of the sample clock edge that captured the sample
    longint time_zero;

    function automatic longint sample_key(int b, longint index);
      return (longint'(b) << 62) | index;
    endfunction

    for (genvar b = 0; b < Bands; b++) begin : g_arrival
      initial begin
        wait (scenario inside {ScenarioHold, ScenarioHoldAxi});
        forever begin
          longint index;
          @(posedge sample_clk[b]);
          // the driver advances its index at this edge, so the sample captured here is one behind
          #1ps;
          index = ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
          if (index >= 0 && watched.exists(sample_key(b, index)) && !arrival.exists(sample_key(b, index)))
            arrival[sample_key(b, index)] = cycle;
        end
      end
    end

    function automatic logic [95:0] time_base(longint m);
      longint ticks = m - time_zero - 4;
      if (ticks < 0) ticks = 0;
      return 96'(ticks) << 29;
    endfunction

    function automatic longint new_index(int number, int b);
      return NewFirst + longint'(number) * EpochPeriod + ((b == 1) ? NewOffset : 0);
    endfunction

    // ==========================================================================
    // LANE PORTS
    // ==========================================================================
    function automatic longint cycles_between(realtime from_ps, realtime to_ps);
      return longint'((to_ps - from_ps) / CorePeriodPs + 0.5);
    endfunction

    // First event of a kind on a lane at or after position from, or -1. A negative channel or
    // index matches any.
    function automatic int find_event(hold_kind_e kind, int lane, int channel, longint index,
                                      int from = 0);
      for (int j = from; j < events.size(); j++) begin
        if (events[j].kind != kind || events[j].lane != lane) continue;
        if (channel >= 0 && events[j].channel != channel) continue;
        if (index >= 0 && events[j].index != index) continue;
        return j;
      end
      return -1;
    endfunction

    task automatic wait_event(hold_kind_e kind, int lane, int channel, longint index, string what);
      longint waited = 0;
      while (find_event(kind, lane, channel, index) < 0) begin
        @(posedge clk);
        check(++waited < WaitLimit, $sformatf("%s not seen within %0d cycles", what, WaitLimit));
      end
    endtask

    // ==========================================================================
    // HOST
    // ==========================================================================
    int track_index[int];
    bit late_start[int];  // started on lane 3 after the cut
    record_t measured[$];  // measurement ring in the order the host read it

    task automatic epoch_commit(longint first, longint offset);
      wr(RegEpochFirstLo, first[31:0]);
      wr(RegEpochFirstHi, first[63:32]);
      wr(RegEpochPeriod, 32'(EpochPeriod));
      wr(RegEpochBand1Offset, offset[31:0]);
      wr(RegTimeCtrl, 32'h2);
      wr(RegTimeCommit, 32'h8);
    endtask

    task automatic band_up(int b);
      logic [31:0] data;
      if (b == 0) u_rf0.release_reset();
      else u_rf1.release_reset();
      repeat (2000) @(posedge clk);
      rd(band_reg(b, RegFeDropped), data);
      first_index[b] = longint'(data);
      fed[b] = first_index[b];
      rd(band_reg(b, RegFeCfgIndexLo), data);
      check(longint'(data) == first_index[b], $sformatf(
            "band %0d: settings taken at %0d, first entry %0d", b, data, first_index[b]));
    endtask

    // The model latches every epoch of the second schedule that the track reaches.
    task automatic start_latching(int channel, chan_cfg_t cfg);
      int k;
      start_track(channel, cfg, k);
      track_index[channel] = k;
      for (int n = 0; n < NewEpochs; n++) begin
        longint index = new_index(n, chans[k].band);
        if (index >= longint'(cfg.start_block) * Block)
          check(nen_model_chan_epoch(chans[k].model, index, n) == 0, "model epoch");
      end
    endtask

    task automatic drain_measurements();
      logic [31:0] wr_ptr;
      longint size = longint'(1) << MeasureLog2;
      rd(ring_reg(1, RegRingWrPtr), wr_ptr);
      while (ring_rd[1] != longint'(wr_ptr)) begin
        record_t r;
        for (int beat = 0; beat < RecordBeats; beat++)
        r[beat] = u_mem.read_beat(RingBase[1] + ring_rd[1] + 16 * beat);
        measured.push_back(r);
        ring_rd[1] = (ring_rd[1] + 64) % size;
      end
      wr(ring_reg(1, RegRingRdPtr), 32'(ring_rd[1]));
    endtask

    task automatic check_epoch_counts(int unsigned completed, int unsigned dropped, string when);
      logic [31:0] data;
      rd(TrackBlock + RegTrackEpochCompleted, data);
      check(data == completed, $sformatf("%s: %0d epoch sets completed, expected %0d", when, data,
                                         completed));
      rd(TrackBlock + RegTrackEpochDropped, data);
      check(data == dropped, $sformatf("%s: %0d epoch sets dropped, expected %0d", when, data,
                                       dropped));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("%s: measurement ring dropped %0d records", when, data));
    endtask

    // ==========================================================================
    // EPOCH SETS
    // ==========================================================================
    epoch_latch_t model_latches[$];

    function automatic void add_present(chandle h, int channel, int number, longint index);
      int k = track_index[channel];
      bit found = 1'b0;
      foreach (model_latches[j]) begin
        epoch_latch_t l = model_latches[j];
        if (int'(l.channel) != channel || longint'(l.index) != index || int'(l.epoch) != number)
          continue;
        nen_model_epoch_entry(h, channel, int'(EntryPresent), 0, chans[k].generation, int'(chans[k].cfg.mode),
                              32'({
                                l.flags.band_gen,
                                3'b0,
                                l.flags.blanked,
                                l.flags.overrun,
                                l.flags.overflow,
                                l.flags.gap,
                                l.flags.valid
                              }), longint'(l.code_frac), int'(l.code_chip), int'(l.code_epoch),
                              int'(l.carr_phase), int'(l.carr_whole), int'(l.dump_count));
        found = 1'b1;
      end
      check(found, $sformatf("channel %0d: no model latch for epoch %0d at %0d", channel, number,
                             index));
    endfunction

    // The cut set holds the entries that band 1's lanes sent before the cut, which are the
    // channels not yet started, and cut entries for the rest.
    function automatic chandle expected_set(bit cut, int number, output bit measured_band[Bands]);
      chandle h;
      longint index[Bands];
      if (cut) begin
        index[0] = OldFirst;
        index[1] = OldFirst + OldOffset;
      end else begin
        for (int b = 0; b < Bands; b++) index[b] = new_index(number, b);
      end
      h = nen_model_epoch_new(number, index[0], index[1]);
      nen_model_epoch_absence(h, 0, 0, int'(cut));
      for (int c = 0; c < Channels; c++) begin
        int b = c / BandChannels;
        if (cut) begin
          if ((b == 1 && !track_index.exists(c)) || late_start.exists(c))
            nen_model_epoch_entry(h, c, int'(EntryDisabled), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end else if (track_index.exists(c)) begin
          add_present(h, c, number, index[b]);
        end else begin
          nen_model_epoch_entry(h, c, int'(EntryDisabled), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        end
      end
      for (int b = 0; b < Bands; b++) begin
        measured_band[b] = !cut && arrival.exists(sample_key(b, index[b]));
        nen_model_epoch_time(h, b, int'(measured_band[b]), 0, 0, 0);
      end
      nen_model_epoch_skew(h, int'(measured_band[0] && measured_band[1]), 0);
      return h;
    endfunction

    function automatic logic [127:0] model_beat(chandle h, int record, int beat);
      return {
        64'(nen_model_epoch_word(h, record, 2 * beat + 1)),
        64'(nen_model_epoch_word(h, record, 2 * beat))
      };
    endfunction

    // Records of set s start at measured[73 s]. Every beat is compared before the test stops.
    function automatic void check_set(int s, bit cut, int number);
      bit measured_band[Bands];
      chandle h = expected_set(cut, number, measured_band);
      int unsigned errors = 0;
      logic [95:0] at[Bands];
      for (int k = 0; k < SetRecords; k++) begin
        record_t r = measured[SetRecords*s+k];
        check(r[0][31:16] == 16'(SetRecords * s + k), $sformatf(
              "measurement record %0d has sequence %0d", SetRecords * s + k, r[0][31:16]));
        for (int beat = 0; beat < RecordBeats; beat++) begin
          logic [127:0] want = model_beat(h, k, beat);
          logic [127:0] mask = '1;
          if (beat == 0) mask[31:16] = '0;
          if (k == 0 && beat == 1) mask[127:64] = '0;
          if (k == 0 && beat >= 2) mask[95:0] = '0;
          if ((r[beat] & mask) != (want & mask)) begin
            if (errors < 20)
              $display("%s epoch %0d record %0d beat %0d: %h, model %h", cut ? "cut" : "new", number,
                       k, beat, r[beat], want);
            errors++;
          end
        end
      end
      check(errors == 0, $sformatf("%s epoch %0d: %0d beats differ from the model",
                                   cut ? "cut" : "new", number, errors));

      // entry times against the capture edges of the epoch samples
      at[0] = measured[SetRecords*s][2][95:0];
      at[1] = measured[SetRecords*s][3][95:0];
      for (int b = 0; b < Bands; b++) begin
        if (measured_band[b]) begin
          longint m = arrival[sample_key(b, new_index(number, b))];
          check(at[b] >= time_base(m - 2) && at[b] <= time_base(m + EntryLatencyMax), $sformatf(
                "epoch %0d band %0d: entry time %h, sample captured at time %h", number, b, at[b],
                time_base(m)));
        end
      end
      if (measured_band[0] && measured_band[1])
        check(measured[SetRecords*s][1][127:64] == 64'(at[1] - at[0]), $sformatf(
              "epoch %0d: skew %h, entry times differ by %h", number,
              measured[SetRecords*s][1][127:64], 64'(at[1] - at[0])));
      check(cut || measured_band[0] && measured_band[1], $sformatf(
            "epoch %0d: an epoch sample never reached the core", number));
      $display("%s epoch %0d at %0d / %0d: 73 records bit-exact", cut ? "cut" : "new", number,
               cut ? OldFirst : new_index(number, 0), cut ? OldFirst + OldOffset : new_index(number, 1));
      nen_model_epoch_free(h);
    endfunction

    // ==========================================================================
    // RECORD PATH STALLS
    // ==========================================================================
    longint axi_stalls;  // cycles with a write address or beat refused
    longint stalls_before;
    int unsigned stall_beats;
    logic [31:0] stall_pointer[2];

    always @(posedge clk) begin
      if (rst_n && nen_top_hold_pkg::enabled &&
          ((axi_req.aw_valid && !axi_rsp.aw_ready) || (axi_req.w_valid && !axi_rsp.w_ready)))
        axi_stalls++;
    end

    // Responses of bursts already written still publish, so the pointers are read after them.
    task automatic stall_records();
      u_mem.aw_ready_permille = 0;
      u_mem.w_ready_permille = 0;
      repeat (20) @(posedge clk);
      stall_beats = u_mem.beats_accepted;
      stalls_before = axi_stalls;
      for (int r = 0; r < 2; r++) rd(ring_reg(r, RegRingWrPtr), stall_pointer[r]);
    endtask

    // Nothing reaches host memory while the stall lasts. Once it ends, every record taken meanwhile
    // is published and none was dropped.
    task automatic release_records(string what);
      logic [31:0] data;
      logic [31:0] pointer[2];
      longint stalls = axi_stalls - stalls_before;
      check(u_mem.beats_accepted == stall_beats, $sformatf(
            "%s: host memory took %0d beats through the stall", what, u_mem.beats_accepted - stall_beats));
      for (int r = 0; r < 2; r++) begin
        rd(ring_reg(r, RegRingWrPtr), data);
        check(data == stall_pointer[r], $sformatf("%s: ring %0d published records through the stall", what, r));
      end
      u_mem.aw_ready_permille = 1000;
      u_mem.w_ready_permille = 1000;
      repeat (2000) @(posedge clk);
      for (int r = 0; r < 2; r++) begin
        rd(ring_reg(r, RegRingWrPtr), pointer[r]);
        rd(ring_reg(r, RegRingDropped), data);
        check(data == 0, $sformatf("%s: ring %0d dropped %0d records", what, r, data));
      end
      $display("%s: AXI refused writes for %0d cycles, %0d dump and %0d measurement records waited",
               what, stalls, (pointer[0] - stall_pointer[0]) / 64, (pointer[1] - stall_pointer[1]) / 64);
    endtask

    // ==========================================================================
    // START BEHIND THE OPEN EPOCH
    // ==========================================================================
    int marks;  // commits of the mark channel

    // The lane frees its commit register when it grants the start, and must then take the mark
    // commit on the same lane.
    task automatic start_behind(int channel, bit epoch_at_port);
      int generation;
      int start_commit;
      int free;
      int offer;
      int wait_cycles;
      longint waited = 0;

      start_latching(channel, short_cfg(1, ModeScalar, 1, HoldStartBlock));
      late_start[channel] = 1'b1;
      wait_event(HoldCommit, HoldLane, channel, -1, "lane 3 taking the start commit");
      start_commit = find_event(HoldCommit, HoldLane, channel, -1);
      check(events[start_commit].action == int'(CommitStart), $sformatf(
            "lane 3 took commit action %0d for channel %0d", events[start_commit].action, channel));
      while (find_event(HoldFree, HoldLane, -1, -1, start_commit + 1) < 0) begin
        @(posedge clk);
        check(++waited < GrantWaitLimit, $sformatf(
              "start of channel %0d not granted within %0d cycles of lane %0d taking it", channel,
              GrantWaitLimit, HoldLane));
      end
      free = find_event(HoldFree, HoldLane, -1, -1, start_commit + 1);
      wait_cycles = int'(cycles_between(events[start_commit].time_ps, events[free].time_ps));

      commit_channel(MarkChannel, CommitUpdate, generation);
      check(generation == ++marks, $sformatf("channel %0d at generation %0d after commit %0d",
                                             MarkChannel, generation, marks));
      repeat (2000) @(posedge clk);
      check(find_event(HoldCommit, HoldLane, MarkChannel, -1, free) >= 0,
            "lane 3 never took the commit behind the start");
      check(find_event(HoldStart, HoldLane, channel, HoldStartBlock) > start_commit,
            $sformatf("no CtxStart for channel %0d", channel));

      offer = find_event(HoldOffer, HoldLane, -1, new_index(0, 1));
      if (epoch_at_port)
        check(offer >= 0 && events[offer].time_ps < events[start_commit].time_ps &&
                  find_event(HoldTaken, HoldLane, -1, new_index(0, 1)) < 0,
              "the new epoch 0 was not waiting at lane 3 through the start");
      else
        check(offer < 0, "the new epoch 0 reached lane 3 while the cut set was held");
      $display("start of channel %0d granted %0d cycles after lane %0d took it (limit %0d)", channel,
               wait_cycles, HoldLane, StartHoldLimit);
      check(wait_cycles <= StartHoldLimit, $sformatf("start waited %0d cycles, limit %0d", wait_cycles,
                                                     StartHoldLimit));
    endtask

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_hold(bit stalled);
      logic [31:0] data;
      longint block;
      int offer;
      int taken;
      int unsigned dumps = 0;
      epoch_latch_t l;

      #1ps rst_n = 1'b0;
      watchdog_cycles = WatchdogCycles;
      short_code_bands(100.0, -100.0, 61);
      model_init();
      repeat (20) @(posedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      time_zero = cycle;
      repeat (200) @(posedge clk);
      nen_top_hold_pkg::enabled = 1'b1;

      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      ring_setup(0, 16);
      ring_setup(1, MeasureLog2);
      for (int n = 0; n < NewEpochs; n++)
      for (int b = 0; b < Bands; b++) watched[sample_key(b, new_index(n, b))] = 1'b1;

      // TRACKS
      // Three on band 0, which runs throughout, and two on lane 3 of band 1, which stays in reset.
      start_latching(0, short_cfg(0, ModeVector, 1, StartBlock));
      start_latching(1, short_cfg(0, ModeVector, 2, StartBlock));
      start_latching(13, short_cfg(0, ModeScalar, 1, StartBlock));
      start_latching(36, short_cfg(1, ModeVector, 1, StartBlock));
      start_latching(37, short_cfg(1, ModeScalar, 1, StartBlock));

      band_up(0);
      epoch_commit(OldFirst, OldOffset);
      wait_event(HoldTaken, HoldLane, -1, OldFirst + OldOffset, "lane 3 taking the first epoch");

      // CUT
      // The second commit comes while band 0's lanes have not been offered epoch 0, so the epoch
      // is cut and its set leaves into the empty ring. Lane 3 keeps it open.
      wait_band_index(0, CutBlock * Block);
      published(0, block);
      check(block + 2 < OldFirst / Block, $sformatf("band 0 at block %0d before the cut", block));
      if (stalled) stall_records();
      epoch_commit(NewFirst, NewOffset);

      // START WITH THE CUT SET HELD
      // The set cannot leave, so the gatherer keeps its buffer and holds the new epoch 0 back
      // from every lane.
      if (stalled) begin
        repeat (3000) @(posedge clk);
        check(nen_top_hold_pkg::record_waits > 0, "the gatherer's record output never waited");
        start_behind(HoldChannel, 1'b0);
        wait_band_index(0, FirstStallEnd * Block);
        $display("gatherer's record output waited %0d cycles", nen_top_hold_pkg::record_waits);
        release_records("first stall");
      end

      wait_event(HoldOffer, HoldLane, -1, new_index(0, 1), "the new epoch 0 at lane 3");
      repeat (3000) @(posedge clk);
      rd(ring_reg(1, RegRingWrPtr), data);
      check(data == SetRecords * 64, $sformatf("measurement ring write pointer %0d after the cut", data));
      check_epoch_counts(1, 0, "after the cut");
      check(find_event(HoldTaken, HoldLane, -1, new_index(0, 1)) < 0,
            "lane 3 took the new epoch 0 while the cut one was open");

      // START WITH THE NEW EPOCH 0 AT THE PORT
      if (stalled) begin
        stall_records();
        start_behind(StalledChannel, 1'b1);
      end else begin
        start_behind(HoldChannel, 1'b1);
      end

      // BAND 1 RUNS
      // The second stall goes on until lane 3 has taken the new epoch 0.
      wait_band_index(0, Band1Block * Block);
      band_up(1);
      if (stalled) begin
        wait_band_index(0, SecondStallEnd * Block);
        check(find_event(HoldTaken, HoldLane, -1, new_index(0, 1)) >= 0,
              "lane 3 had not taken the new epoch 0 by the end of the second stall");
        release_records("second stall");
      end
      wait_band_index(0, DropBlock * Block);
      offer = find_event(HoldOffer, HoldLane, -1, new_index(0, 1));
      taken = find_event(HoldTaken, HoldLane, -1, new_index(0, 1));
      check(taken >= 0, "lane 3 never took the new epoch 0");
      $display("new epoch 0 waited %0d cycles at lane %0d behind the cut one",
               cycles_between(events[offer].time_ps, events[taken].time_ps), HoldLane);

      // RING FULL, THEN DRAINED
      // The first set of the new schedule completed with 54 free records and is dropped whole.
      rd(ring_reg(1, RegRingWrPtr), data);
      check(data == SetRecords * 64, $sformatf("measurement ring write pointer %0d with no room", data));
      check_epoch_counts(1, 1, "ring out of room");
      drain_measurements();
      wait_band_index(0, DrainBlock * Block);
      check_epoch_counts(2, 1, "after the first drain");
      drain_measurements();
      wait_band_index(0, EndBlock * Block);
      check_epoch_counts(3, 1, "at the end");
      drain_measurements();
      check(measured.size() == 3 * SetRecords, $sformatf(
            "%0d measurement records, expected three sets", measured.size()));

      // RESULTS
      finish_all();
      for (int b = 0; b < Bands; b++) check_band_clean(b);
      rd(ring_reg(0, RegRingDropped), data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      foreach (chans[k]) begin
        check(chans[k].matched > 0, $sformatf("channel %0d: no dump compared", chans[k].channel));
        while (model_latch_pop(chans[k].model, l)) model_latches.push_back(l);
      end
      foreach (late_start[c]) begin
        check(chans[track_index[c]].dump_index.size() > 0, $sformatf("no dump of channel %0d", c));
        $display("channel %0d: first dump at %0d bit-exact", c, chans[track_index[c]].dump_index[0]);
      end
      check_set(0, 1'b1, 0);
      check_set(1, 1'b0, 1);
      check_set(2, 1'b0, 2);
      foreach (chans[k]) begin
        $display("channel %0d: %0d dumps bit-exact", chans[k].channel, chans[k].matched);
        dumps += chans[k].matched;
      end
      $display("%0d dump records and %0d measurement records bit-exact, AXI refused writes for %0d cycles",
               dumps, 3 * SetRecords, axi_stalls);
    endtask

    initial begin
      wait (scenario inside {ScenarioHold, ScenarioHoldAxi});
      run_hold(scenario == ScenarioHoldAxi);
      finish_scenario();
    end
  end
