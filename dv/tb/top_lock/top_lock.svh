  // LOCK STATE, C/N0 AND DATA BITS AGAINST THE LOCK REFERENCE
  if (1) begin : g_lock
    import nen_model_lock_dpi::*;

    localparam int unsigned IrqTrack = 5;
    localparam longint StartBlock = 4;
    localparam int unsigned Signals = 5;
    localparam int unsigned BitPeriod = 20;  // 1 ms dumps per data bit
    localparam int unsigned Window = 1;  // 2 dumps per estimate
    localparam int unsigned RecordBits = 1;
    localparam int unsigned DataSignal = 4;  // the one carrying 50 bit/s data in the long run
    localparam int unsigned DataRecords = 3;  // data-bit records the long run waits for
    localparam longint DumpSpacing = 48_000;  // samples per code period, close enough to place the polls
    localparam longint PollDelay = 8_000;
    localparam longint RemoveAhead = 50;  // samples of the last window with signal that are already without it

    // Five C/A signals from 30 to 50 dB-Hz, each with a code epoch about 12 us after the start block.
    // In the long run the 50 dB-Hz one carries alternating data bits, whose first edge falls at the
    // first code epoch after the start.
    localparam real SetCn0[Signals] = '{30.0, 35.0, 40.0, 45.0, 50.0};
    localparam real Doppler[Signals] = '{-2500.0, -1200.0, 300.0, 1700.0, 2900.0};
    localparam int Prn[Signals] = '{1, 2, 3, 4, 5};
    localparam real CodeAtZero = 968.0;
    localparam real DataCodeAtZero = 19.0 * 1023.0 + 968.0;
    localparam string DataBits = "0101010101010101010101010101010101010101";
    localparam bit Removed[Signals] = '{0, 0, 0, 1, 1};  // signals that leave in the short run

    // record rings in host memory
    localparam logic [63:0] DumpRingBase = 64'h0000_0040_0010_0000;
    localparam int unsigned DumpRingLog2 = 16;
    localparam logic [63:0] BitsRingBase = 64'h0000_0040_0040_0000;
    localparam int unsigned BitsRingLog2 = 14;

    localparam logic [31:0] TrackLockThreshold = 32'h080;
    localparam logic [31:0] TrackSyncCtrl = 32'h084;
    localparam logic [31:0] TrackRecordBits = 32'h088;
    localparam logic [31:0] TrackIntPending = 32'h018;
    localparam logic [31:0] TrackLossStatus = 32'h020;
    localparam logic [31:0] TrackLossEnable = 32'h030;
    localparam logic [31:0] TrackSyncStatus = 32'h040;
    localparam logic [31:0] TrackSlipStatus = 32'h060;
    localparam logic [31:0] TrackLocked = 32'h0A0;
    localparam logic [31:0] TrackSynced = 32'h0B0;
    localparam logic [31:0] TrackChanCfg = 32'h200;
    localparam logic [31:0] TrackChanEstimate = 32'h400;
    localparam logic [31:0] TrackChanStatus = 32'h600;
    localparam int CnThreshold = 40 * 256;  // 2^-8 dB-Hz
    localparam int PliThreshold = 32'h4000;
    localparam logic [31:0] SyncCtrl = 32'h0001_0101;

    bit long_run;

    `include "top_host.svh"

    // ==========================================================================
    // LANE AND LOOP MODELS
    // ==========================================================================
    // They give the code epoch of every dump, which the dump record does not carry, and the dump
    // records themselves are checked against them.
    typedef struct {
      int         channel;
      chan_cfg_t  cfg;
      loop_coef_t coef;
      chandle     model;
      int         dumps;
    } chan_t;

    // Band 0 uses the shared bench's front-end, ring and loop models and fed index.
    chan_t chans[Signals];
    dump_t model_dumps[longint];

    function automatic longint dump_key(int channel, longint index);
      return (index << 7) | longint'(channel);
    endfunction

    function automatic void run_models(longint t);
      dump_t d;
      loop_update_t u;
      int r;
      feed(0, t);
      foreach (chans[k]) begin
        forever begin
          r = nen_model_chan_run(chans[k].model, ring_model[0], t);
          check(r >= 0, $sformatf("channel %0d: model run failed", chans[k].channel));
          while (model_dump_pop(
              chans[k].model, d
          )) begin
            check(model_loop_dump(loop_model, d, u) == 1, $sformatf("channel %0d: no model update", d.channel));
            void'(nen_model_chan_update(
                chans[k].model, int'(u.generation), int'(u.carr_correction), longint'(signed'(u.code_correction))
            ));
            model_dumps[dump_key(int'(d.channel), longint'(d.index))] = d;
            chans[k].dumps++;
          end
          if (r != RunWait) break;
        end
      end
    endfunction

    // ==========================================================================
    // LOCK REFERENCE ON THE DUMPS IN HOST MEMORY
    // ==========================================================================
    typedef struct {
      bit     restart;
      bit     window_end;
      bit     estimate;
      int     cn0;
      int     pli;
      bit     locked;
      bit     loss;
      bit     sync;
      bit     slip;
      bit     record;
      longint words[4];
    } outcome_t;

    typedef struct {
      int     windows;
      int     estimates;
      longint window_start;
      real    worst_error;
      longint restart_index;
      bit     locked_with_signal;  // the last window with signal ended locked
      bit     clear_checked;       // the first window without signal has ended
      longint loss_index;
    } track_t;

    chandle lock_ref;
    track_t tracks[Signals];
    logic [63:0] want_records[$][4];
    int unsigned dumps_read;
    int unsigned status_estimate_differences;
    int unsigned windows_locked;
    int unsigned losses_checked;
    longint removed_at = -1;

    function automatic outcome_t reference_dump(dump_t d);
      outcome_t o;
      int word = lock_reference_dump(lock_ref, int'(d.channel), d, lock_flags(d), o.pli, o.words);
      o.restart = word[0];
      o.window_end = word[1];
      o.estimate = word[2];
      o.locked = word[3];
      o.loss = word[4];
      o.sync = word[5];
      o.slip = word[6];
      o.record = word[7];
      o.cn0 = (word >> 16) & 32'hffff;
      return o;
    endfunction

    // A removed channel whose last window with signal ended locked must report the loss at the end of
    // its first window wholly without signal.
    function automatic void window_ended(int k, dump_t d, outcome_t o);
      real cn0 = real'(o.cn0) / 256.0;
      real error = (cn0 > SetCn0[k]) ? cn0 - SetCn0[k] : SetCn0[k] - cn0;
      bit  with_signal = !Removed[k] || removed_at < 0 || tracks[k].window_start < removed_at;
      tracks[k].windows++;
      if (o.estimate) tracks[k].estimates++;
      $display(
          "[cycle %0d] channel %0d window %0d to %0d: C/N0 %.2f dB-Hz, set %.1f, signal %0d, PLI %0d, estimate %0d, locked %0d",
          cycle, chans[k].channel, tracks[k].window_start, d.index, cn0, SetCn0[k], with_signal, o.pli, o.estimate,
          o.locked);
      if (with_signal) begin
        if (error > tracks[k].worst_error) tracks[k].worst_error = error;
        if (o.locked) windows_locked++;
        tracks[k].locked_with_signal = o.locked;
      end else if (!tracks[k].clear_checked) begin
        tracks[k].clear_checked = 1'b1;
        tracks[k].loss_index = longint'(d.index);
        if (tracks[k].locked_with_signal) begin
          check(o.locked == 0 && o.loss == 1, $sformatf(
                "channel %0d: first window without signal (%0d to %0d) ended locked %0d loss %0d",
                chans[k].channel,
                tracks[k].window_start,
                d.index,
                o.locked,
                o.loss
                ));
          losses_checked++;
        end
      end
      tracks[k].window_start = longint'(d.index);
    endfunction

    // Every dump record in host memory equals the lane model's dump and goes through the lock reference.
    task automatic read_dump_ring();
      logic [31:0] wr_ptr;
      logic [31:0] data;
      rd(ring_reg(0, RegRingWrPtr), wr_ptr);
      rd(ring_reg(0, RegRingDropped), data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      for (longint offset = 64 * longint'(dumps_read); offset < longint'(wr_ptr); offset += 64) begin
        record_t r;
        dump_t d;
        bit [15:0] seq;
        outcome_t o;
        int k;
        for (int beat = 0; beat < RecordBeats; beat++) r[beat] = u_mem.read_beat(DumpRingBase + offset + 16 * beat);
        d = decode_dump(r);
        seq = r[0][31:16];
        check(r[0][7:0] == 8'h01 && seq == 16'(dumps_read), $sformatf(
              "dump record %0d: type %h sequence %0d", dumps_read, r[0][7:0], seq));
        check(model_dumps.exists(dump_key(int'(d.channel), longint'(d.index))), $sformatf(
              "dump record %0d not in the lane model: %s", dumps_read, dump_text(d)));
        d.code_epoch = model_dumps[dump_key(int'(d.channel), longint'(d.index))].code_epoch;
        check(same_dump(d, model_dumps[dump_key(int'(d.channel), longint'(d.index))]), $sformatf(
              "dump record %0d: %s, model %s",
              dumps_read,
              dump_text(
                  d
              ),
              dump_text(
                  model_dumps[dump_key(int'(d.channel), longint'(d.index))]
              )
              ));
        o = reference_dump(d);
        k = int'(d.channel);
        check(k < Signals, $sformatf("dump of channel %0d", k));
        if (o.restart) begin
          tracks[k].restart_index = longint'(d.index);
          tracks[k].window_start  = longint'(d.index);
        end
        if (o.window_end) window_ended(k, d, o);
        if (o.record) begin
          logic [63:0] words[4];
          for (int w = 0; w < 4; w++) words[w] = 64'(o.words[w]);
          want_records.push_back(words);
        end
        dumps_read++;
      end
    endtask

    // ==========================================================================
    // REGISTERS AGAINST THE REFERENCE
    // ==========================================================================
    int unsigned polls;

    task automatic compare_register(logic [31:0] offset, logic [31:0] mask, string what);
      logic [31:0] data;
      longint want = nen_model_lock_register(lock_ref, int'(offset));
      check(want >= 0, $sformatf("no reference value for offset %h", offset));
      rd(TrackBlock + offset, data);
      check((data & mask) == (32'(want) & mask), $sformatf("%s: %h, reference %h", what, data, 32'(want)));
      if (mask[2] == 1'b0 && data[2] != want[2]) begin
        status_estimate_differences++;
        $display("[cycle %0d] %s: estimate-present bit %0d, reference %0d", cycle, what, data[2], want[2]);
      end
    endtask

    task automatic compare_registers();
      for (int k = 0; k < Signals; k++) begin
        int c = chans[k].channel;
        compare_register(TrackChanEstimate + 4 * c, '1, $sformatf("channel %0d estimate", c));
        compare_register(TrackChanStatus + 4 * c, ~32'h4, $sformatf("channel %0d status", c));
      end
      compare_register(TrackLocked, '1, "locked map");
      compare_register(TrackSynced, '1, "synced map");
      compare_register(TrackLossStatus, '1, "loss status");
      compare_register(TrackSyncStatus, '1, "sync status");
      compare_register(TrackSlipStatus, '1, "slip status");
      compare_register(TrackIntPending, '1, "tracking pending");
      check(irq[IrqTrack] == (nen_model_lock_register(lock_ref, int'(TrackIntPending)) != 0), $sformatf(
            "tracking interrupt %0d", irq[IrqTrack]));
      polls++;
    endtask

    // Every data-bit record in host memory equals the reference's, and the extracted bits of the data
    // signal equal the generated bits up to the Costas sign.
    int unsigned records_read;
    int unsigned data_bits;
    int data_sign;

    task automatic read_bits_ring();
      logic [31:0] wr_ptr;
      logic [31:0] data;
      rd(ring_reg(3, RegRingWrPtr), wr_ptr);
      rd(ring_reg(3, RegRingDropped), data);
      check(data == 0, $sformatf("bits ring dropped %0d records", data));
      for (longint offset = 64 * records_read; offset < longint'(wr_ptr); offset += 64) begin
        record_t r;
        logic [63:0] got[4];
        for (int beat = 0; beat < RecordBeats; beat++) r[beat] = u_mem.read_beat(BitsRingBase + offset + 16 * beat);
        for (int beat = 0; beat < 2; beat++) begin
          got[2*beat]   = r[beat][63:0];
          got[2*beat+1] = r[beat][127:64];
        end
        check(r[2] == '0 && r[3] == '0, $sformatf("bits record %0d: beats 2 and 3 not zero", records_read));
        check(r[0][31:16] == 16'(records_read), $sformatf("bits record %0d has sequence %0d", records_read, r[0][31:16]));
        check(records_read < want_records.size(), $sformatf("bits record %0d not in the reference", records_read));
        got[0][31:16] = '0;
        for (int w = 0; w < 4; w++) begin
          check(got[w] == want_records[records_read][w], $sformatf(
                "bits record %0d word %0d: %h, reference %h", records_read, w, got[w], want_records[records_read][w]));
        end
        if (long_run && int'(got[0][15:8]) == chans[DataSignal].channel) begin
          int count = int'(got[0][55:48]);
          for (int j = 0; j < count; j++) begin
            longint bit_edge = longint'(got[1]) + longint'(j) * BitPeriod * DumpSpacing;
            real chips = nen_gen_dpi_code_phase(u_rf0.generator, DataSignal, bit_edge + DumpSpacing / 2);
            int bit_index = int'($floor(chips / 1023.0)) / int'(BitPeriod);
            int sent = (DataBits[bit_index%DataBits.len()] == "1") ? 1 : 0;
            int sign = (int'(got[2][j]) == sent) ? 1 : -1;
            if (data_sign == 0) data_sign = sign;
            check(sign == data_sign, $sformatf(
                  "data bit %0d at %0d: extracted %0d, sent %0d", j, bit_edge, got[2][j], sent));
            data_bits++;
          end
        end
        records_read++;
      end
    endtask

    // ==========================================================================
    // SIGNAL REMOVAL
    // ==========================================================================
    // The removed signals leave on a sample just ahead of the end of their first window, found from the
    // generator's code phase at the restart dump. From there the band carries the same noise and the
    // other signals, from a second generator advanced to the same sample.
    string band0_args;
    string removed_args;

    function automatic longint window_boundary(int k);
      longint first = tracks[k].restart_index;
      real chips = nen_gen_dpi_code_phase(u_rf0.generator, k, first);
      real rate = (nen_gen_dpi_code_phase(u_rf0.generator, k, first + DumpSpacing) - chips) / real'(DumpSpacing);
      real epoch = $floor(chips / 1023.0 + 0.5) + real'(1 << Window);
      return first + longint'($floor((epoch * 1023.0 - chips) / rate));
    endfunction

    task automatic remove_signals(longint at);
      chandle second = nen_gen_dpi_open(removed_args);
      check(second != null, "generator without the removed signals");
      while (u_rf0.index < at - 3000) @(posedge clk);
      check(longint'(u_rf0.buffer.size()) < at, $sformatf(
            "band 0 has taken %0d samples, removal at %0d", u_rf0.buffer.size(), at));
      while (longint'(u_rf0.buffer.size()) < at) u_rf0.push(nen_gen_dpi_next(u_rf0.generator));
      for (longint n = 0; n < at; n++) void'(nen_gen_dpi_next(second));
      u_rf0.generator = second;
      removed_at = at;
      $display("[cycle %0d] signals removed from band-0 index %0d", cycle, at);
    endtask


    // ==========================================================================
    // C/N0 OF THE MODEL CHAIN OVER FULL WINDOWS
    // ==========================================================================
    // The generator, front-end, lane, loop and lock models that top_lock checks the RTL against, run on
    // their own for the windows the C/N0 limit is stated for, which the RTL run cannot reach. Five
    // signals are tracked at 1 ms with windows of 4,096 dumps and five at 20 ms with windows of 512. Each
    // signal has its own generator, front end and ring, because in one band the cross-correlation of the
    // others adds to the noise the estimate sees (+chain_shared measures that).
    localparam int unsigned ChainSignals = 10;
    localparam real ChainCn0[ChainSignals] = '{30.0, 35.0, 40.0, 45.0, 50.0, 30.0, 35.0, 40.0, 45.0, 50.0};
    localparam real ChainDoppler[ChainSignals] = '{
        -2500.0,
        -1200.0,
        300.0,
        1700.0,
        2900.0,
        -3100.0,
        -700.0,
        900.0,
        2200.0,
        3600.0
    };
    localparam int ChainPeriods[ChainSignals] = '{1, 1, 1, 1, 1, 20, 20, 20, 20, 20};
    localparam int ChainShortWindow = 12;  // 2^k dumps at 1 ms
    localparam int ChainLongWindow = 9;  // 2^k dumps at 20 ms
    localparam real Cn0Limit = 1.0;  // dB, lock chapter
    localparam longint ChainStep = 2048;

    // Noise tap at whole chips d (2 to 4, the lane's reach) from the prompt where the code's periodic
    // autocorrelation is -1 at d - 1, d and d + 1, or failing that where it is smallest at d. At 4 chips,
    // PRNs 2, 3, 4 and 9 have -65/1023, which puts the signal 24 dB down into the noise tap.
    function automatic int null_tap(code_cfg_t code);
      int chips[1023];
      int corr[6];
      int best = 4;
      for (int j = 0; j < 1023; j++) chips[j] = (model_code_chip(code, 1'b0, j) != 0) ? -1 : 1;
      for (int d = 1; d <= 5; d++) begin
        corr[d] = 0;
        for (int j = 0; j < 1023; j++) corr[d] += chips[j] * chips[(j+d)%1023];
        corr[d] = (corr[d] < 0) ? -corr[d] : corr[d];
      end
      for (int d = 4; d >= 2; d--) begin
        if (corr[d-1] == 1 && corr[d] == 1 && corr[d+1] == 1) return 64 * d;
        if (corr[d] < corr[best]) best = d;
      end
      return 64 * best;
    endfunction

    task automatic chain_run();
      int unsigned selected = '1;
      int noise_tap = -1;
      int k_short = ChainShortWindow;
      int k_long = ChainLongWindow;
      int wanted = 1;
      bit shared = $test$plusargs("chain_shared");
      int streams = shared ? 1 : ChainSignals;
      chandle gen[ChainSignals];
      chandle fe[ChainSignals];
      chandle ring[ChainSignals];
      chandle loop = nen_model_loop_new();
      chandle lock = nen_model_lock_new();
      chandle model[ChainSignals];
      fe_cfg_t fe_cfg = '0;
      int windows[ChainSignals];
      int locked[ChainSignals];
      real worst[ChainSignals];
      real sum[ChainSignals];
      real prompt_power[ChainSignals];
      real noise_power[ChainSignals];
      longint window_first[ChainSignals];
      int window_dumps[ChainSignals];
      int outside = 0;
      longint index = 0;
      int waiting = 0;

      // experiment settings
      void'($value$plusargs("chain_signals=%h", selected));
      void'($value$plusargs("chain_noise_tap=%d", noise_tap));
      void'($value$plusargs("chain_k_short=%d", k_short));
      void'($value$plusargs("chain_k_long=%d", k_long));
      void'($value$plusargs("chain_windows=%d", wanted));

      // generators and front ends
      fe_cfg.gain = 8'd32;
      for (int s = 0; s < streams; s++) begin
        string args = $sformatf("--seed %0d --ppm 100", 71 + s);
        for (int k = 0; k < ChainSignals; k++) begin
          real cn0 = selected[k] ? ChainCn0[k] : -200.0;
          if (!shared && k != s) continue;
          args = {args, $sformatf(" --ca prn=%0d,cn0=%.1f,dopp=%.1f,code=%.1f", k + 1, cn0, ChainDoppler[k], CodeAtZero)};
        end
        gen[s] = nen_gen_dpi_open(args);
        check(gen[s] != null, "chain generator");
        fe[s] = nen_model_fe_new();
        model_fe_commit(fe[s], fe_cfg);
        ring[s] = nen_model_ring_new();
      end

      // tracks
      for (int k = 0; k < ChainSignals; k++) begin
        int window = (ChainPeriods[k] == 1) ? k_short : k_long;
        int stream = shared ? 0 : k;
        int noise_tap_k;
        chan_cfg_t cfg = truth_cfg(gen[stream], shared ? k : 0, 100.0, 1575.42e6, ChainDoppler[k],
                                   ca_code(ca_taps(k + 1)), ModeScalar, ChainPeriods[k], StartBlock);
        loop_coef_t coef = (ChainPeriods[k] == 1) ? make_coef(1575.42e6, 1.0e-3) :
            make_coef(1575.42e6, 20.0e-3, 5.0);
        if (!selected[k]) continue;
        if (noise_tap < 0) noise_tap_k = null_tap(cfg.code);
        else noise_tap_k = noise_tap;
        cfg.tap_offset[TapNoise] = tap_offset_t'(noise_tap_k);
        $display("chain channel %0d: PRN %0d, noise tap %0d/64 chip", k, k + 1, noise_tap_k);
        model[k] = nen_model_chan_new(k);
        check(model_chan_start(model[k], cfg) == 0, "chain model start");
        nen_model_chan_set_generation(model[k], 1);
        model_loop_coef(loop, k, coef);
        nen_model_loop_commit(loop, k, 1);
        nen_model_lock_channel(lock, k, 0, window);
        windows[k] = 0;
        locked[k] = 0;
        worst[k] = 0.0;
        sum[k] = 0.0;
        prompt_power[k] = 0.0;
        noise_power[k] = 0.0;
        window_dumps[k] = 0;
        waiting++;
      end

      while (waiting > 0) begin
        longint upto = index + ChainStep;
        if ((index / ChainStep) % 24_000 == 0) begin
          $display("C/N0 chain: sample %0d", index);
          $fflush();
        end

        // samples into the rings
        for (int s = 0; s < streams; s++) begin
          if (!shared && (!selected[s] || windows[s] >= wanted)) continue;
          for (longint n = index; n < upto; n++) begin
            byte unsigned v = nen_gen_dpi_next(gen[s]);
            void'(nen_model_fe_feed(fe[s], ring[s], n, 1, int'(signed'(v[3:0])), int'(signed'(v[7:4]))));
          end
        end
        index = upto;

        // tracks and estimates
        for (int k = 0; k < ChainSignals; k++) begin
          int r;
          int stream = shared ? 0 : k;
          dump_t d;
          loop_update_t u;
          outcome_t o;
          if (!selected[k] || (!shared && windows[k] >= wanted)) continue;
          forever begin
            r = nen_model_chan_run(model[k], ring[stream], upto - 1024);
            check(r >= 0, $sformatf("chain channel %0d: model run failed", k));
            while (model_dump_pop(
                model[k], d
            )) begin
              int word;
              check(model_loop_dump(loop, d, u) == 1, $sformatf("chain channel %0d: no model update", k));
              void'(nen_model_chan_update(
                  model[k], int'(u.generation), int'(u.carr_correction), longint'(signed'(u.code_correction))
              ));
              word = lock_reference_dump(lock, k, d, 1, o.pli, o.words);
              if (word[0]) begin
                window_first[k] = longint'(d.index);
              end else begin
                prompt_power[k] += real'(d.acc[TapPrompt].i) ** 2 + real'(d.acc[TapPrompt].q) ** 2;
                noise_power[k] += real'(d.acc[TapNoise].i) ** 2 + real'(d.acc[TapNoise].q) ** 2;
                window_dumps[k]++;
              end

              // The same window in floating point tells the estimator's arithmetic from the chain, and the
              // noise-tap power per sample shows what the other signals add to the noise floor.
              if (word[1]) begin
                real cn0 = real'((word >> 16) & 32'hffff) / 256.0;
                real error = cn0 - ChainCn0[k];
                real size = (error < 0.0) ? -error : error;
                real span = real'(longint'(d.index) - window_first[k]);
                real seconds = span / SampleRate / real'(window_dumps[k]);
                real float_cn0 = 10.0 * $log10((prompt_power[k] - noise_power[k]) / noise_power[k] / seconds);
                windows[k]++;
                if (word[3]) locked[k]++;
                if (size > worst[k]) worst[k] = size;
                sum[k] += error;
                if (windows[k] == wanted) waiting--;
                $display(
                    "chain channel %0d (%0d ms, 2^%0d dumps) window %0d ending at %0d: C/N0 %.2f dB-Hz (float %.2f), set %.1f, noise %.2f per sample, PLI %0d, locked %0d",
                    k, ChainPeriods[k], (ChainPeriods[k] == 1) ? k_short : k_long, windows[k], d.index, cn0, float_cn0,
                    ChainCn0[k], noise_power[k] / span, o.pli, word[3]);
                checks++;
                if (size > Cn0Limit) outside++;
                window_first[k] = longint'(d.index);
                prompt_power[k] = 0.0;
                noise_power[k]  = 0.0;
                window_dumps[k] = 0;
              end
            end
            if (r != RunWait) break;
          end
        end
      end

      for (int k = 0; k < ChainSignals; k++) begin
        if (!selected[k]) continue;
        $display(
            "C/N0 chain %.1f dB-Hz at %0d ms: %0d windows of %0d dumps, %0d locked, mean error %.2f dB, worst %.2f dB (limit %.1f dB)",
            ChainCn0[k], ChainPeriods[k], windows[k], 1 << ((ChainPeriods[k] == 1) ? k_short : k_long), locked[k],
            sum[k] / windows[k], worst[k], Cn0Limit);
      end
      $display("C/N0 chain: %0d samples, %0d windows outside %.1f dB", index, outside, Cn0Limit);
      check(outside == 0, $sformatf("%0d windows of the model chain outside %.1f dB of the set C/N0", outside, Cn0Limit));
    endtask

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    function automatic string signal_args(bit remove);
      string args = "--seed 61 --ppm 100";
      for (int k = 0; k < Signals; k++) begin
        real cn0 = (remove && Removed[k]) ? -200.0 : SetCn0[k];
        args = {
          args,
          $sformatf(
              " --ca prn=%0d,cn0=%.1f,dopp=%.1f,code=%.1f",
              Prn[k],
              cn0,
              Doppler[k],
              (long_run && k == DataSignal) ? DataCodeAtZero : CodeAtZero
          )
        };
        if (long_run && k == DataSignal) args = {args, ",bits=", DataBits};
      end
      return args;
    endfunction

    task automatic run_lock();
      logic [31:0] data;
      longint block;
      longint poll_at;
      longint remove_at;
      fe_cfg_t settings;
      bit done;

      long_run = $test$plusargs("long");
      if ($test$plusargs("cn0_model")) begin
        chain_run();
        return;
      end

      #1ps rst_n = 1'b0;
      watchdog_cycles = long_run ? 64'd60_000_000 : 64'd3_000_000;
      u_rf0.set_ppm(100.0);
      u_rf1.set_ppm(-100.0);
      remove_at = -1;
      band0_args = signal_args(1'b0);
      removed_args = signal_args(1'b1);
      check(u_rf0.use_generator(band0_args) == 0, "band 0 generator");
      check(u_rf1.use_generator("--seed 62 --ppm -100") == 0, "band 1 generator");

      settings = '0;
      settings.gain = 8'd32;
      fe_model[0] = nen_model_fe_new();
      ring_model[0] = nen_model_ring_new();
      model_fe_commit(fe_model[0], settings);
      loop_model = nen_model_loop_new();
      lock_ref   = nen_model_lock_new();
      nen_model_lock_set(lock_ref, CnThreshold, PliThreshold, int'(SyncCtrl[7:0]), int'(SyncCtrl[15:8]),
                         int'(SyncCtrl[17:16]), RecordBits);

      for (int k = 0; k < Signals; k++) begin
        chans[k].channel = k;
        chans[k].cfg = truth_cfg(u_rf0.generator, k, 100.0, 1575.42e6, Doppler[k], ca_code(ca_taps(Prn[k])),
                                 ModeScalar, 1, StartBlock);
        chans[k].cfg.tap_offset[TapNoise] = tap_offset_t'(null_tap(chans[k].cfg.code));
        $display("channel %0d PRN %0d noise tap %0d chips", k, Prn[k], int'(chans[k].cfg.tap_offset[TapNoise]) / 64);
        chans[k].coef = make_coef(1575.42e6, 1.0e-3);
        chans[k].model = nen_model_chan_new(k);
        check(model_chan_start(chans[k].model, chans[k].cfg) == 0, "model start");
        nen_model_chan_set_generation(chans[k].model, 1);
        model_loop_coef(loop_model, k, chans[k].coef);
        nen_model_loop_commit(loop_model, k, 1);
        nen_model_lock_channel(lock_ref, k, BitPeriod, Window);
      end

      repeat (20) @(posedge clk);
      rst_n = 1'b1;
      repeat (200) @(posedge clk);

      for (int b = 0; b < Bands; b++) fe_setup(b, settings);
      ring_place(0, DumpRingBase, DumpRingLog2);
      ring_place(3, BitsRingBase, BitsRingLog2);
      wr(TrackBlock + TrackLockThreshold, {16'(PliThreshold), 16'(CnThreshold)});
      wr(TrackBlock + TrackSyncCtrl, SyncCtrl);
      wr(TrackBlock + TrackRecordBits, RecordBits);
      wr(TrackBlock + TrackLossEnable, 32'h1F);
      nen_model_lock_write(lock_ref, int'(TrackLossEnable), 32'h1F);
      foreach (chans[k]) begin
        wr(TrackBlock + TrackChanCfg + 4 * chans[k].channel, {20'b0, 4'(Window), 3'b0, 5'(BitPeriod)});
        rd(TrackBlock + TrackChanCfg + 4 * chans[k].channel, data);
        check(data == {20'b0, 4'(Window), 3'b0, 5'(BitPeriod)}, $sformatf(
              "channel %0d lock settings read %h", chans[k].channel, data));
        write_coef(chans[k].channel, chans[k].coef);
        stage_channel(chans[k].cfg);
        commit_generation(chans[k].channel, CommitStart, 1);
      end

      fork
        u_rf0.release_reset();
        u_rf1.release_reset();
      join
      repeat (2000) @(posedge clk);
      rd(band_reg(0, RegFeDropped), data);
      fed[0] = longint'(data);
      $display("[cycle %0d] bands running from band-0 index %0d", cycle, fed[0]);

      // The registers are read 8,000 samples after each dump, when the lock unit has taken every dump
      // before and the next one is far off. The models run to the middle of that gap.
      poll_at = StartBlock * 512 + 600 + PollDelay;
      done = 1'b0;
      while (!done) begin
        if (remove_at >= 0 && removed_at < 0 && remove_at - 3000 < poll_at) remove_signals(remove_at);
        while (u_rf0.index < poll_at) @(posedge clk);
        published(0, block);
        run_models(poll_at - PollDelay / 2);
        read_dump_ring();
        compare_registers();
        read_bits_ring();

        if (!long_run && remove_at < 0 && tracks[3].windows == 0 && tracks[4].windows == 0 &&
            tracks[3].restart_index > 0 && tracks[4].restart_index > 0) begin
          remove_at = window_boundary(3);
          if (window_boundary(4) < remove_at) remove_at = window_boundary(4);
          remove_at -= RemoveAhead;
          $display("[cycle %0d] removal planned at band-0 index %0d", cycle, remove_at);
        end
        if (long_run) done = data_bits >= DataRecords * RecordBits;
        else done = tracks[3].clear_checked && tracks[4].clear_checked;
        poll_at += DumpSpacing;
      end

      // RESULTS
      check(windows_locked > 0, "no window ended locked with the signal present");
      foreach (chans[k]) begin
        check(tracks[k].windows >= 1, $sformatf("channel %0d: no window ended", chans[k].channel));
        if (!long_run && Removed[k]) begin
          check(tracks[k].clear_checked, $sformatf("channel %0d: no window without signal", chans[k].channel));
        end
      end
      if (long_run) begin
        check(data_bits >= DataRecords * RecordBits, $sformatf("%0d data bits extracted", data_bits));
      end else begin
        check(losses_checked > 0, "no removed channel was locked before the removal");
        rd(TrackBlock + TrackIntPending, data);
        check(data[1] == 1'b1, $sformatf("tracking pending %h, loss expected", data));
      end
      check(records_read == want_records.size(), $sformatf(
            "%0d bits records in host memory, reference %0d", records_read, want_records.size()));
      foreach (chans[k]) begin
        $display("channel %0d at %.1f dB-Hz: %0d dumps, %0d windows (%0d with an estimate), worst C/N0 error %.2f dB",
                 chans[k].channel, SetCn0[k], chans[k].dumps, tracks[k].windows, tracks[k].estimates,
                 tracks[k].worst_error);
        if (!long_run && Removed[k]) begin
          $display(
              "channel %0d: locked before the removal %0d, first window without signal ends at %0d, %0d samples after the removal at %0d",
              chans[k].channel, tracks[k].locked_with_signal, tracks[k].loss_index, tracks[k].loss_index - removed_at,
              removed_at);
        end
      end
      $display(
          "%0d polls, %0d dump records, %0d windows locked with signal, %0d losses checked, %0d bits records, %0d data bits",
          polls, dumps_read, windows_locked, losses_checked, records_read, data_bits);
      check(status_estimate_differences == 0, $sformatf(
            "%0d channel status reads differ from the reference in the estimate-present bit only",
            status_estimate_differences
            ));
    endtask

    initial begin
      wait (scenario == ScenarioLock);
      run_lock();
      finish_scenario();
    end
  end
