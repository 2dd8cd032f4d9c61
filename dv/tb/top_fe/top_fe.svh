  // FRONT-END GAPS, BLANKING AND HISTOGRAMS, AND A COMMANDED CYCLE SLIP, AGAINST THE MODELS
  if (1) begin : g_fe
    import nen_model_lock_dpi::*;

    localparam longint StartBlock = 4;
    localparam longint EndIndex = 120_000;  // band-0 samples before both sample clocks stop
    localparam longint PollAt[3] = '{30_000, 75_000, 100_000};  // band-0 samples of the histogram polls

    // Band 0 carries the short code with alternating data bits. Band 1 carries it without data at a
    // fixed generator gain, with radar-like pulses far above the noise and two stretches of RF valid low.
    localparam int unsigned BitPeriod = 4;  // code periods per data bit, and dumps per bit of the slip channel
    localparam longint SyncBy = 90_000;  // band-0 sample by which the lock reference must declare bit sync
    localparam longint CommandAhead = 6_000;  // samples from the push of the command to its sample
    localparam logic [15:0] SlipTag = 16'h5A17;
    localparam int unsigned GapCount = 2;
    localparam longint GapAt[GapCount] = '{40_000, 80_100};  // the second one spans a block boundary
    localparam longint GapLength[GapCount] = '{1, 300};
    localparam string PulseArgs = "--pulse freq=2.0e6,jn=20,period=4.0e-4,width=3.0e-6,start=2.5e-4";

    // channels
    localparam int SlipChannel = 0;  // scalar, band 0
    localparam int VectorChannel = 40;  // vector, two periods per integration
    localparam int ScalarChannel = 47;
    localparam int Tracked[3] = '{SlipChannel, VectorChannel, ScalarChannel};

    // lock unit
    localparam int unsigned IrqTrack = 5;
    localparam int unsigned Window = 1;  // 2 dumps per estimate
    localparam int unsigned RecordBits = 1;
    localparam int CnThreshold = 32'h1A00;
    localparam int PliThreshold = 32'h4000;
    localparam logic [31:0] SyncCtrl = 32'h0001_0202;  // slip shift 1, margin 2, minimum 2
    localparam int unsigned BitsRingLog2 = 14;

    localparam logic [31:0] TrackIntPending = 32'h018;
    localparam logic [31:0] TrackLossStatus = 32'h020;
    localparam logic [31:0] TrackSyncStatus = 32'h040;
    localparam logic [31:0] TrackSlipStatus = 32'h060;
    localparam logic [31:0] TrackSlipEnable = 32'h070;
    localparam logic [31:0] TrackLockThreshold = 32'h080;
    localparam logic [31:0] TrackSyncCtrl = 32'h084;
    localparam logic [31:0] TrackRecordBits = 32'h088;
    localparam logic [31:0] TrackLocked = 32'h0A0;
    localparam logic [31:0] TrackSynced = 32'h0B0;
    localparam logic [31:0] TrackChanCfg = 32'h200;
    localparam logic [31:0] TrackChanEstimate = 32'h400;
    localparam logic [31:0] TrackChanStatus = 32'h600;

    // front-end statistics
    localparam logic [31:0] RegFeBlanked = 32'h34;
    localparam logic [31:0] RegFeAgcBin = 32'h80;  // + 0x20 rail + 4 bin
    localparam int StatusGaps = 2;  // model status fields
    localparam int StatusOverflows = 3;
    localparam int StatusBlanked = 4;
    localparam int StatusRestarts = 5;
    localparam int StatusAgcWindows = 6;
    localparam int StatusAgcBin = 16;

    typedef logic [2*AgcBins-1:0][AgcCountWidth-1:0] bank_t;  // rail I counts 0 to 7, then rail Q

    typedef struct {
      logic [31:0] gaps;
      logic [31:0] overflows;
      logic [31:0] blanked;
      logic [15:0] restarts;
      logic [15:0] windows;
      bank_t       counts;
    } fe_stats_t;

    // ==========================================================================
    // FRONT-END MODEL
    // ==========================================================================
    // The model takes RF valid as the driver presented it. Every histogram bank the model publishes is
    // kept by its window number, so a bank held in hardware can be matched with it later.
    bank_t agc_bank[longint];
    int model_windows[Bands];
    int unsigned banks_compared;

    function automatic bit rf_valid_at(int b, longint k);
      return (b == 0) ? !u_rf0.is_gap(k) : !u_rf1.is_gap(k);
    endfunction

    function automatic fe_stats_t model_stats(int b);
      fe_stats_t s;
      s.gaps = 32'(nen_model_fe_status(fe_model[b], StatusGaps));
      s.overflows = 32'(nen_model_fe_status(fe_model[b], StatusOverflows));
      s.blanked = 32'(nen_model_fe_status(fe_model[b], StatusBlanked));
      s.restarts = 16'(nen_model_fe_status(fe_model[b], StatusRestarts));
      s.windows = 16'(nen_model_fe_status(fe_model[b], StatusAgcWindows));
      for (int j = 0; j < 2 * AgcBins; j++) s.counts[j] = AgcCountWidth'(nen_model_fe_status(fe_model[b], StatusAgcBin + j));
      return s;
    endfunction

    function automatic void feed_band(int b, longint upto);
      while (fed[b] < upto) begin
        byte unsigned s = rf_byte(b, fed[b]);
        int windows;
        void'(nen_model_fe_feed(
            fe_model[b], ring_model[b], fed[b], int'(rf_valid_at(b, fed[b])), int'(signed'(s[3:0])), int'(signed'(s[7:4]))
        ));
        fed[b]++;
        windows = int'(nen_model_fe_status(fe_model[b], StatusAgcWindows));
        if (windows != model_windows[b]) begin
          fe_stats_t published_bank = model_stats(b);
          model_windows[b] = windows;
          agc_bank[(longint'(b) << 32) | longint'(windows)] = published_bank.counts;
        end
      end
    endfunction

    task automatic read_stats(int b, output fe_stats_t s);
      logic [31:0] data;
      rd(band_reg(b, RegFeGaps), s.gaps);
      rd(band_reg(b, RegFeOverflows), s.overflows);
      rd(band_reg(b, RegFeBlanked), s.blanked);
      rd(band_reg(b, RegFeRestarts), data);
      s.restarts = data[15:0];
      s.windows  = data[31:16];
      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < AgcBins; k++) begin
          rd(band_reg(b, RegFeAgcBin + 32'h20 * r + 4 * k), data);
          s.counts[AgcBins*r+k] = data[AgcCountWidth-1:0];
        end
      end
    endtask

    function automatic void compare_bank(int b, logic [15:0] windows, bank_t counts, string when);
      longint key = (longint'(b) << 32) | longint'(windows);
      soft_check(windows != 0, $sformatf("band %0d %s: no histogram window published", b, when));
      soft_check(agc_bank.exists(key), $sformatf("band %0d %s: window %0d never published by the model", b, when, windows));
      if (!agc_bank.exists(key)) return;
      for (int j = 0; j < 2 * AgcBins; j++) begin
        soft_check(counts[j] == agc_bank[key][j], $sformatf(
              "band %0d %s: window %0d rail %0d bin %0d counts %0d, model %0d", b, when, windows, j / AgcBins,
              j % AgcBins, counts[j], agc_bank[key][j]));
      end
      banks_compared++;
    endfunction

    // Statistics held by FE_SNAPSHOT while the band runs. The copy is taken at some entry between the end
    // of the newest published block and the newest sample the driver has presented, so the counters must
    // lie between the model's at those two points, and the histogram bank must be the model's bank of the
    // window number read with it.
    task automatic snapshot_poll(int b);
      fe_stats_t hw;
      fe_stats_t low;
      fe_stats_t high;
      longint pub;
      longint first;
      longint last;
      published(b, pub);
      first = (pub + 1) * 512;
      wr(band_reg(b, RegFeSnapshot), 32'h1);
      last = ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
      read_stats(b, hw);
      wr(band_reg(b, RegFeSnapshot), 32'h0);
      check(fed[b] <= first, $sformatf("band %0d: model fed to %0d, beyond the published %0d", b, fed[b], first));
      feed_band(b, first);
      low = model_stats(b);
      feed_band(b, last);
      high = model_stats(b);
      soft_check(hw.gaps >= low.gaps && hw.gaps <= high.gaps, $sformatf(
            "band %0d held gaps %0d, model %0d to %0d between %0d and %0d", b, hw.gaps, low.gaps, high.gaps, first, last));
      soft_check(hw.blanked >= low.blanked && hw.blanked <= high.blanked, $sformatf(
            "band %0d held blanked %0d, model %0d to %0d between %0d and %0d", b, hw.blanked, low.blanked, high.blanked,
            first, last));
      soft_check(hw.windows >= low.windows && hw.windows <= high.windows, $sformatf(
            "band %0d held window count %0d, model %0d to %0d between %0d and %0d", b, hw.windows, low.windows,
            high.windows, first, last));
      soft_check(hw.overflows == low.overflows && hw.restarts == 0, $sformatf(
            "band %0d held overflows %0d restarts %0d, model %0d and 0", b, hw.overflows, hw.restarts, low.overflows));
      compare_bank(b, hw.windows, hw.counts, $sformatf("snapshot near %0d", last));
      $display("[cycle %0d] band %0d snapshot between %0d and %0d: %0d gaps, %0d blanked, window %0d", cycle, b, first,
               last, hw.gaps, hw.blanked, hw.windows);
    endtask

    // With the sample clock stopped the front end has taken every entry written, and by the front-end
    // chapter an entry is written on the edge after its capture, so the last captured sample stays out.
    task automatic final_stats(int b, longint edges);
      fe_stats_t hw;
      fe_stats_t want;
      logic [31:0] data;
      feed_band(b, edges - 1);
      want = model_stats(b);
      read_stats(b, hw);
      soft_check(hw.gaps == want.gaps && hw.overflows == want.overflows && hw.blanked == want.blanked &&
            hw.restarts == want.restarts && hw.windows == want.windows, $sformatf(
            "band %0d stopped after %0d edges: gaps %0d overflows %0d blanked %0d restarts %0d windows %0d, model %0d %0d %0d %0d %0d",
            b, edges, hw.gaps, hw.overflows, hw.blanked, hw.restarts, hw.windows, want.gaps, want.overflows,
            want.blanked, want.restarts, want.windows));
      compare_bank(b, hw.windows, hw.counts, "at the end");
      if (b == 1) begin
        longint gaps = 0;
        for (int g = 0; g < GapCount; g++) gaps += GapLength[g];
        soft_check(longint'(hw.gaps) == gaps && hw.blanked != 0, $sformatf(
              "band 1: %0d gap samples, %0d driven with RF valid low, %0d blanked", hw.gaps, gaps, hw.blanked));
      end else begin
        soft_check(hw.gaps == 0 && hw.blanked == 0, $sformatf("band 0: %0d gaps, %0d blanked", hw.gaps, hw.blanked));
      end
      rd(band_reg(b, RegFeDropped), data);
      soft_check(longint'(data) == first_index[b], $sformatf(
            "band %0d dropped %0d entries after its start", b, longint'(data) - first_index[b]));
      $display("band %0d after %0d samples: %0d gaps, %0d blanked, %0d histogram windows, all as the model", b,
               edges - 1, hw.gaps, hw.blanked, hw.windows);
    endtask

    // ==========================================================================
    // DUMPS AND THE LOCK REFERENCE
    // ==========================================================================
    typedef struct {
      bit     restart;
      bit     window_end;
      bit     sync;
      bit     slip;
      bit     record;
      longint words[4];
    } outcome_t;

    chandle lock_ref;
    longint lock_order[$];  // dump keys in ring order
    dump_t model_dump[longint];
    longint slip_index[$];
    longint sync_index = -1;
    logic [63:0] want_records[$][4];
    int unsigned lock_dumps;

    function automatic longint dump_key(int channel, longint index);
      return (index << 7) | longint'(channel);
    endfunction

    function automatic outcome_t reference_dump(dump_t d);
      outcome_t o;
      int pli;
      int word = lock_reference_dump(lock_ref, int'(d.channel), d, lock_flags(d), pli, o.words);
      o.restart = word[0];
      o.window_end = word[1];
      o.sync = word[5];
      o.slip = word[6];
      o.record = word[7];
      return o;
    endfunction

    // Every dump record of ring 0 goes to its track and, in ring order, to the lock reference.
    task automatic read_dumps();
      logic [31:0] wr_ptr;
      logic [31:0] data;
      longint size = longint'(1) << ring_log2[0];
      rd(ring_reg(0, RegRingWrPtr), wr_ptr);
      rd(ring_reg(0, RegRingDropped), data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      while (ring_rd[0] != longint'(wr_ptr)) begin
        record_t r;
        dump_t d;
        for (int beat = 0; beat < RecordBeats; beat++) r[beat] = u_mem.read_beat(RingBase[0] + ring_rd[0] + 16 * beat);
        check(r[0][7:0] == 8'h01 && r[0][31:16] == 16'(ring_seq[0]), $sformatf(
              "dump ring record %0d: type %h sequence %0d", ring_seq[0], r[0][7:0], r[0][31:16]));
        take_dump(r, ring_rd[0]);
        d = decode_dump(r);
        lock_order.push_back(dump_key(int'(d.channel), longint'(d.index)));
        ring_seq[0]++;
        records_read[0]++;
        ring_rd[0] = (ring_rd[0] + 64) % size;
      end
      wr(ring_reg(0, RegRingRdPtr), 32'(ring_rd[0]));
    endtask

    // The lock reference takes the model's copy of each dump, which carries the code epoch the record lacks
    // and which match_track has compared with the record.
    function automatic void feed_lock();
      while (lock_order.size() > 0 && model_dump.exists(lock_order[0])) begin
        dump_t d = model_dump[lock_order.pop_front()];
        outcome_t o = reference_dump(d);
        if (o.sync) begin
          soft_check(int'(d.channel) == SlipChannel && sync_index < 0, $sformatf(
                "lock reference declares bit sync on channel %0d at %0d", d.channel, d.index));
          sync_index = longint'(d.index);
          $display("lock reference: bit sync of channel %0d at %0d", d.channel, d.index);
        end
        if (o.slip) begin
          slip_index.push_back(longint'(d.index));
          $display("lock reference: slip of channel %0d at %0d", d.channel, d.index);
        end
        if (o.record) begin
          logic [63:0] words[4];
          for (int w = 0; w < 4; w++) words[w] = 64'(o.words[w]);
          want_records.push_back(words);
        end
        lock_dumps++;
      end
    endfunction

    // Dumps of a track in host memory against the model's, in order.
    function automatic void match_track(int k);
      while (chans[k].hw.size() > 0 && chans[k].want.size() > 0) begin
        dump_t got = chans[k].hw.pop_front();
        dump_t want = chans[k].want.pop_front();
        soft_check(got.channel == want.channel && got.generation == want.generation && got.mode == want.mode &&
                   got.index == want.index && got.dump_count[7:0] == want.dump_count[7:0] &&
                   got.flags == want.flags && got.acc == want.acc, $sformatf(
                   "channel %0d dump %0d at %0d: flags %p P (%0d, %0d), model at %0d flags %p P (%0d, %0d)",
                   chans[k].channel, chans[k].matched, got.index, got.flags, got.acc[TapPrompt].i,
                   got.acc[TapPrompt].q, want.index, want.flags, want.acc[TapPrompt].i, want.acc[TapPrompt].q));
        chans[k].dump_index.push_back(longint'(want.index));
        chans[k].matched++;
      end
    endfunction

    // Dumps in host memory against the lane and loop models, up to the newest published blocks.
    task automatic catch_up();
      longint pub[Bands];
      read_dumps();
      for (int b = 0; b < Bands; b++) begin
        published(b, pub[b]);
        feed_band(b, (pub[b] + 1) * 512);
      end
      foreach (chans[k]) begin
        model_run(k, (pub[chans[k].band] + 1) * 512);
        foreach (chans[k].want[j])
          model_dump[dump_key(int'(chans[k].want[j].channel), longint'(chans[k].want[j].index))] = chans[k].want[j];
        match_track(k);
      end
      feed_lock();
    endtask

    task automatic run_to(longint upto);
      while (u_rf0.index < upto) begin
        repeat (20_000) @(posedge clk);
        catch_up();
      end
    endtask

    task automatic compare_lock(logic [31:0] offset, string what);
      logic [31:0] data;
      longint want = nen_model_lock_register(lock_ref, int'(offset));
      soft_check(want >= 0, $sformatf("no reference value for offset %h", offset));
      rd(TrackBlock + offset, data);
      soft_check(data == 32'(want), $sformatf("%s: %h, lock reference %h", what, data, 32'(want)));
    endtask

    task automatic compare_lock_all();
      foreach (chans[k]) begin
        int c = chans[k].channel;
        compare_lock(TrackChanEstimate + 4 * c, $sformatf("channel %0d estimate", c));
        compare_lock(TrackChanStatus + 4 * c, $sformatf("channel %0d status", c));
      end
      for (int w = 0; w < 3; w++) begin
        compare_lock(TrackLocked + 4 * w, $sformatf("locked map %0d", w));
        compare_lock(TrackSynced + 4 * w, $sformatf("synced map %0d", w));
        compare_lock(TrackLossStatus + 4 * w, $sformatf("loss status %0d", w));
        compare_lock(TrackSyncStatus + 4 * w, $sformatf("sync status %0d", w));
        compare_lock(TrackSlipStatus + 4 * w, $sformatf("slip status %0d", w));
      end
      compare_lock(TrackIntPending, "tracking pending");
      soft_check(irq[IrqTrack] == (nen_model_lock_register(lock_ref, int'(TrackIntPending)) != 0), $sformatf(
            "tracking interrupt %0d, pending %h in the reference", irq[IrqTrack],
            nen_model_lock_register(lock_ref, int'(TrackIntPending))));
    endtask

    // Data-bit records in ring 3 against the reference's.
    task automatic read_bits();
      logic [31:0] wr_ptr;
      logic [31:0] data;
      int unsigned count = 0;
      longint size = longint'(1) << ring_log2[3];
      rd(ring_reg(3, RegRingWrPtr), wr_ptr);
      rd(ring_reg(3, RegRingDropped), data);
      check(data == 0, $sformatf("bits ring dropped %0d records", data));
      while (ring_rd[3] != longint'(wr_ptr)) begin
        record_t r;
        logic [63:0] got[4];
        for (int beat = 0; beat < RecordBeats; beat++) r[beat] = u_mem.read_beat(RingBase[3] + ring_rd[3] + 16 * beat);
        for (int beat = 0; beat < 2; beat++) begin
          got[2*beat]   = r[beat][63:0];
          got[2*beat+1] = r[beat][127:64];
        end
        soft_check(r[2] == '0 && r[3] == '0, $sformatf("bits record %0d: beats 2 and 3 not zero", count));
        soft_check(r[0][31:16] == 16'(count), $sformatf("bits record %0d has sequence %0d", count, r[0][31:16]));
        soft_check(count < want_records.size(), $sformatf("bits record %0d not in the lock reference", count));
        if (count >= want_records.size()) break;
        got[0][31:16] = '0;
        for (int w = 0; w < 4; w++) begin
          soft_check(got[w] == want_records[count][w], $sformatf(
                "bits record %0d word %0d: %h, lock reference %h", count, w, got[w], want_records[count][w]));
        end
        count++;
        ring_rd[3] = (ring_rd[3] + 64) % size;
      end
      soft_check(count == want_records.size() && count > 0, $sformatf(
            "%0d bits records in host memory, lock reference %0d", count, want_records.size()));
    endtask

    // ==========================================================================
    // GAP RULE
    // ==========================================================================
    // Written from the interface chapter without the models: flags are kept per block, so a dump is
    // flagged with a gap and invalid exactly when its integration took a sample of a block that holds a
    // sample with RF valid low.
    function automatic bit gap_in_blocks(longint first_block, longint last_block);
      for (int g = 0; g < GapCount; g++) begin
        if ((GapAt[g] + GapLength[g] - 1) / 512 >= first_block && GapAt[g] / 512 <= last_block) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic void check_gap_rule(int k, output int unsigned flagged, output int unsigned blanked);
      longint first = longint'(chans[k].cfg.start_block) * 512;
      flagged = 0;
      blanked = 0;
      foreach (chans[k].dump_index[j]) begin
        longint index = chans[k].dump_index[j];
        dump_t d = model_dump[dump_key(chans[k].channel, index)];
        bit touched = (chans[k].band == 1) && gap_in_blocks(first / 512, (index - 1) / 512);
        soft_check(d.flags.gap == touched && d.flags.valid == !touched && !d.flags.overflow && !d.flags.overrun,
              $sformatf("channel %0d dump at %0d (samples from %0d): gap %0d valid %0d, rule gives gap %0d",
                        chans[k].channel, index, first, d.flags.gap, d.flags.valid, touched));
        if (touched) flagged++;
        if (d.flags.blanked) blanked++;
        first = index;
      end
    endfunction

    // ==========================================================================
    // SLIP COMMAND
    // ==========================================================================
    // First band-0 sample at which the generator's code phase of the signal has reached the period.
    function automatic longint period_start(longint period, longint near);
      real target = 127.0 * real'(period);
      real chips = nen_gen_dpi_code_phase(u_rf0.generator, 0, near);
      real rate = (nen_gen_dpi_code_phase(u_rf0.generator, 0, near + 10_000) - chips) / 10_000.0;
      longint k = near + longint'($floor((target - chips) / rate));
      while (nen_gen_dpi_code_phase(u_rf0.generator, 0, k) >= target) k--;
      while (nen_gen_dpi_code_phase(u_rf0.generator, 0, k) < target) k++;
      return k;
    endfunction

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_fe();
      logic [31:0] data;
      longint period;
      longint edges[Bands];
      int slip_track;
      int other;
      nco_cmd_t command = '0;
      int unsigned gap_dumps = 0;
      int unsigned blanked_dumps = 0;

      watchdog_cycles = 3_000_000;

      // IF
      u_rf0.set_ppm(100.0);
      u_rf1.set_ppm(-100.0);
      check(u_rf0.use_generator($sformatf(
            "--seed 41 --ppm 100 --mem cn0=54,dopp=700,code=20.2,carrier=1575.42e6,ppb=%0d,bits=01,chips=%s",
            BitPeriod, short_chips())) == 0, "band 0 generator");
      check(u_rf1.use_generator($sformatf(
            "--seed 42 --ppm -100 --gain 1.5 --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=%s %s",
            short_chips(), PulseArgs)) == 0, "band 1 generator");
      for (int g = 0; g < GapCount; g++) u_rf1.add_gap(GapAt[g], GapLength[g]);

      // front ends, the same for hardware and model
      fe_cfg[0] = '0;
      fe_cfg[0].dc_enable = 1'b1;
      fe_cfg[0].dc_shift = 5'd12;
      fe_cfg[0].gain = 8'd32;
      fe_cfg[0].agc_window = 24'd4096;
      fe_cfg[1] = '0;
      fe_cfg[1].dc_enable = 1'b1;
      fe_cfg[1].dc_shift = 5'd10;
      fe_cfg[1].blank_enable = 1'b1;
      fe_cfg[1].blank_threshold = 16'd176;
      fe_cfg[1].blank_hold = 16'd8;
      fe_cfg[1].gain = 8'd40;
      fe_cfg[1].agc_window = 24'd3000;
      model_init();
      lock_ref = nen_model_lock_new();
      nen_model_lock_set(lock_ref, CnThreshold, PliThreshold, int'(SyncCtrl[7:0]), int'(SyncCtrl[15:8]),
                         int'(SyncCtrl[17:16]), RecordBits);

      core_up();
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      ring_setup(0, 16);
      ring_setup(3, BitsRingLog2);
      wr(TrackBlock + TrackLockThreshold, {16'(PliThreshold), 16'(CnThreshold)});
      wr(TrackBlock + TrackSyncCtrl, SyncCtrl);
      wr(TrackBlock + TrackRecordBits, RecordBits);
      wr(TrackBlock + TrackSlipEnable, 32'(1 << SlipChannel));
      nen_model_lock_write(lock_ref, int'(TrackSlipEnable), 32'(1 << SlipChannel));

      // Only the slip channel has a bit period, so no other channel can declare bit sync or slip.
      for (int j = 0; j < 3; j++) begin
        int unsigned bits = (Tracked[j] == SlipChannel) ? BitPeriod : 0;
        wr(TrackBlock + TrackChanCfg + 4 * Tracked[j], {20'b0, 4'(Window), 3'b0, 5'(bits)});
        nen_model_lock_channel(lock_ref, Tracked[j], int'(bits), Window);
      end
      start_track(SlipChannel, short_cfg(0, ModeScalar, 1, StartBlock), slip_track);
      start_track(VectorChannel, short_cfg(1, ModeVector, 2, StartBlock), other);
      start_track(ScalarChannel, short_cfg(1, ModeScalar, 1, StartBlock), other);

      bands_up();
      $display("[cycle %0d] bands running from %0d and %0d", cycle, first_index[0], first_index[1]);

      run_to(PollAt[0]);
      for (int b = 0; b < Bands; b++) snapshot_poll(b);

      // Once the lock reference has declared bit sync, half a cycle of carrier phase on the slip channel
      // at the first code epoch in the middle of a data bit that leaves time for the push. The generator's
      // bits change at every fourth epoch, at periods 0, 4, 8 and so on.
      while (sync_index < 0 && u_rf0.index < SyncBy) run_to(u_rf0.index + 1);
      soft_check(sync_index >= 0, $sformatf("no bit sync in the lock reference by band-0 sample %0d", SyncBy));
      begin
        longint near = u_rf0.index + CommandAhead;
        period = longint'($ceil(nen_gen_dpi_code_phase(u_rf0.generator, 0, near) / 127.0));
        while (period % longint'(BitPeriod) != 2) period++;
        command.channel = channel_t'(SlipChannel);
        command.tag = SlipTag;
        command.index = sample_index_t'(period_start(period, near));
        command.carr_adjust = 32'sh8000_0000;
      end
      $display("[cycle %0d] half-cycle command at %0d, start of code period %0d, band 0 at %0d", cycle,
               command.index, period, u_rf0.index);

      // no slip flagged ahead of the command
      rd(TrackBlock + TrackSlipStatus, data);
      soft_check(data == 0, $sformatf("slip status %h before the half-cycle command", data));
      rd(TrackBlock + TrackIntPending, data);
      soft_check(data[3] == 1'b0 && irq[IrqTrack] == 1'b0, $sformatf("tracking pending %h before the command", data));
      check(model_command(chans[slip_track].model, command) == 0, "model refused the half-cycle command");
      push_command(command);

      for (int p = 1; p < 3; p++) begin
        run_to(PollAt[p]);
        for (int b = 0; b < Bands; b++) snapshot_poll(b);
      end
      run_to(EndIndex);

      // Both sample clocks stop, so every statistic settles and every dump drains to host memory.
      u_rf0.stop();
      u_rf1.stop();
      repeat (2000) @(posedge clk);
      edges[0] = u_rf0.index;
      edges[1] = u_rf1.index;
      for (int b = 0; b < Bands; b++) final_stats(b, edges[b]);
      repeat (40_000) @(posedge clk);
      check(u_rf0.index == edges[0] && u_rf1.index == edges[1], "a sample clock ran on after its stop");
      $display("[cycle %0d] sample clocks stopped after %0d and %0d edges", cycle, edges[0], edges[1]);

      // dumps
      catch_up();
      begin
        longint pub[Bands];
        for (int b = 0; b < Bands; b++) published(b, pub[b]);
        foreach (chans[j]) begin
          soft_check(chans[j].hw.size() == 0, $sformatf("channel %0d: %0d dumps in host memory beyond the model",
                                                        chans[j].channel, chans[j].hw.size()));
          foreach (chans[j].want[n]) begin
            soft_check(longint'(chans[j].want[n].index) >= pub[chans[j].band] * 512, $sformatf(
                       "channel %0d: model dump at %0d missing from host memory", chans[j].channel,
                       chans[j].want[n].index));
          end
        end
      end
      soft_check(lock_order.size() == 0, $sformatf("%0d dumps never reached the lock reference", lock_order.size()));
      foreach (chans[j]) begin
        int unsigned flagged;
        int unsigned blanked;
        check_gap_rule(j, flagged, blanked);
        gap_dumps += flagged;
        blanked_dumps += blanked;
        soft_check(chans[j].matched >= 8, $sformatf("channel %0d: only %0d dumps", chans[j].channel, chans[j].matched));
        $display("channel %0d (band %0d, %s): %0d dumps bit-exact, %0d with a gap, %0d with blanked samples",
                 chans[j].channel, chans[j].band, chans[j].cfg.mode.name(), chans[j].matched, flagged, blanked);
        if (chans[j].band == 1) soft_check(flagged > 0, $sformatf("channel %0d: no dump with a gap", chans[j].channel));
      end
      soft_check(blanked_dumps > 0, "no dump with blanked samples");

      // command outcome in hardware and model
      pop_outcomes();
      soft_check(outcome_of.exists(int'(SlipTag)) && outcome_of[int'(SlipTag)].status == CmdApplied &&
                outcome_of[int'(SlipTag)].index == command.index, "half-cycle command not applied at its sample");
      begin
        int tag;
        int status;
        longint index;
        soft_check(nen_model_outcome_pop(chans[slip_track].model, tag, status, index) != 0 && tag == int'(SlipTag) &&
                  status == int'(CmdApplied) && index == longint'(command.index), $sformatf(
              "model outcome of the half-cycle command: tag %h status %0d at %0d", tag, status, index));
      end

      // The reference flags exactly one slip, on the first dump whose integration lies after the command,
      // and the lock unit must show it, raise the interrupt and clear it on a write of one.
      soft_check(sync_index >= 0 && sync_index < longint'(command.index), $sformatf(
            "bit sync at %0d, not before the command at %0d", sync_index, command.index));
      soft_check(slip_index.size() == 1, $sformatf("%0d slips in the lock reference", slip_index.size()));
      begin
        longint after = -1;
        longint slip = (slip_index.size() > 0) ? slip_index[0] : -1;
        foreach (chans[slip_track].dump_index[j]) begin
          if (after < 0 && chans[slip_track].dump_index[j] > longint'(command.index) + 512)
            after = chans[slip_track].dump_index[j];
        end
        soft_check(after >= 0 && slip == after, $sformatf(
              "lock reference slip at %0d, first dump after the command at %0d", slip, after));
      end
      compare_lock_all();
      soft_check(irq[IrqTrack] == 1'b1, "no tracking interrupt after the slip");
      wr(TrackBlock + TrackSlipStatus, 32'(1 << SlipChannel));
      nen_model_lock_write(lock_ref, int'(TrackSlipStatus), 32'(1 << SlipChannel));
      compare_lock(TrackSlipStatus, "slip status after its clear");
      compare_lock(TrackIntPending, "tracking pending after the slip clear");
      soft_check(irq[IrqTrack] == 1'b0, "tracking interrupt still high after the slip clear");
      read_bits();

      $display("%0d dumps bit-exact, %0d with a gap, %0d with blanked samples, %0d through the lock reference",
               records_read[0], gap_dumps, blanked_dumps, lock_dumps);
      $display("%0d histogram banks compared, %0d slips flagged after the command at %0d, %0d bits records",
               banks_compared, slip_index.size(), command.index, want_records.size());
      check_soft_failures();
    endtask

    initial begin
      wait (scenario == ScenarioFe);
      run_fe();
      finish_scenario();
    end
  end
