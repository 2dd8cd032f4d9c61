// Top-level CW interference: notches converge on a tone inside a C/A channel's band and its
// prompt power recovers.

  if (1) begin : g_notch
    localparam longint RunSamples = 250_000;  // band-0 samples before the records are read
    localparam longint StartBlock = 4;
    localparam real Ppm = 100.0;
    localparam real Doppler = 1500.0;
    localparam string SignalArgs = {
      "--seed 31 --ppm 100 --no-agc --gain 1.0 --ca prn=5,cn0=53,dopp=1500,code=966.3"
    };
    // J/N 12 dB at C/N0 53 dB-Hz in 48 MHz is a jammer-to-signal ratio of 35.8 dB
    localparam int ToneJn = 12;

    // notch settings and the front-end chapter's convergence bound for them
    localparam int unsigned Notch0Step = 4;
    localparam int unsigned Notch1Step = 9;
    localparam int unsigned NotchPole = 7;
    localparam longint ConvergenceBound = (64'd1 << (Notch0Step + 7)) + 8192;

    // margins against the clean run
    localparam real PromptMarginDb = 1.0;  // mean over the dumps after convergence
    localparam real DumpMarginDb = 2.0;  // each of those dumps
    localparam real NoiseMarginDb = 3.0;
    localparam real UnnotchedNoiseDb = 6.0;  // least noise-tap rise without the notches

    int unsigned tone_offset = 700_000;  // Hz above the C/A carrier, +tone_offset=
    real tone_hz;

    function automatic void margin(bit ok, string what, inout int unsigned misses);
      checks++;
      if (!ok) begin
        $display("[cycle %0d] missed: %s", cycle, what);
        misses++;
      end
    endfunction

    // ========================================================================
    // CHANNELS AND MODEL RUNS
    // ========================================================================
    // Three model runs take the same settings: the jammed input as the hardware sees it, the
    // same input without the tone, and the jammed input with both notches off.
    localparam int unsigned Runs = 3;
    localparam int unsigned RunJammed = 0;
    localparam int unsigned RunClean = 1;
    localparam int unsigned RunUnnotched = 2;

    typedef struct {
      int         channel;
      chan_cfg_t  cfg;
      loop_coef_t coef;
      chandle     model[Runs];
      dump_t      hw[$];
      dump_t      want[Runs][$];
    } track_t;

    track_t tracks[$];
    chandle run_fe[Runs];
    chandle run_ring[Runs];
    chandle run_loop[Runs];
    fe_cfg_t run_cfg[Runs];
    longint run_fed;
    chandle clean_generator;
    longint clean_position;

    // band 1 stays in reset, so only band 0 carries a signal
    function automatic chan_cfg_t band0_cfg(code_cfg_t code, chan_mode_e mode, int periods,
                                            longint start_block);
      return truth_cfg(u_rf0.generator, 0, Ppm, 1575.42e6, Doppler, code, mode, periods,
                       start_block);
    endfunction

    // Each run's front end takes its own input from the first entry the hardware popped.
    function automatic void run_feed(longint upto);
      byte unsigned s[Runs];
      while (run_fed < upto) begin
        s[RunJammed] = u_rf0.sample_at(run_fed);
        s[RunUnnotched] = s[RunJammed];
        while (clean_position <= run_fed) begin
          s[RunClean] = nen_gen_dpi_next(clean_generator);
          clean_position++;
        end
        for (int r = 0; r < int'(Runs); r++) begin
          void'(nen_model_fe_feed(
              run_fe[r], run_ring[r], run_fed, 1, int'(signed'(s[r][3:0])), int'(signed'(s[r][7:4]))
          ));
        end
        run_fed++;
      end
    endfunction

    function automatic void run_model(int k, int r, longint upto);
      dump_t want[$];
      tracks[k].model[r] = nen_model_chan_new(tracks[k].channel);
      check(model_chan_start(tracks[k].model[r], tracks[k].cfg) == 0, "model start");
      nen_model_chan_set_generation(tracks[k].model[r], 1);
      if (tracks[k].cfg.mode != ModeVector) begin
        model_loop_coef(run_loop[r], tracks[k].channel, tracks[k].coef);
        nen_model_loop_commit(run_loop[r], tracks[k].channel, 1);
      end
      run_closed(tracks[k].model[r], run_ring[r], run_loop[r], upto, want,
                 $sformatf("channel %0d run %0d", tracks[k].channel, r));
      foreach (want[j]) tracks[k].want[r].push_back(want[j]);
    endfunction

    // ========================================================================
    // RECORDS
    // ========================================================================
    // Each dump goes to the track it belongs to.
    task automatic read_dumps();
      dump_t dumps[$];
      read_dumps_from_start(dumps);
      foreach (dumps[j]) begin
        dump_t d = dumps[j];
        bit found = 1'b0;
        foreach (tracks[k]) begin
          if (tracks[k].channel == int'(d.channel) && d.generation == 8'd1) begin
            tracks[k].hw.push_back(d);
            found = 1'b1;
          end
        end
        check(found, $sformatf("dump of channel %0d generation %0d, which was never started",
                               d.channel, d.generation));
      end
    endtask

    function automatic real real_power(acc_pair_t a);
      return real'(a.i) * real'(a.i) + real'(a.q) * real'(a.q);
    endfunction

    function automatic real db(real ratio);
      return 10.0 * $log10(ratio);
    endfunction

    // The hardware dumps equal the jammed model run bit for bit. Dumps whose integration starts
    // after the notch converged are summed against the clean run, and the noise tap shows that
    // the tone would have reached the correlators without the notches.
    function automatic void compare(
        int k, longint complete, longint converged_by, inout real prompt_hw,
        inout real prompt_clean, inout real noise_hw, inout real noise_clean,
        inout real noise_unnotched, inout real worst_db, inout int unsigned counted);
      for (int r = 0; r < int'(Runs); r++) begin
        check(tracks[k].want[r].size() >= tracks[k].hw.size(), $sformatf(
              "channel %0d: run %0d has %0d dumps, hardware %0d",
              tracks[k].channel,
              r,
              tracks[k].want[r].size(),
              tracks[k].hw.size()
              ));
      end
      foreach (tracks[k].hw[j]) begin
        dump_t got = tracks[k].hw[j];
        dump_t want = tracks[k].want[RunJammed][j];
        dump_t clean = tracks[k].want[RunClean][j];
        dump_t unnotched = tracks[k].want[RunUnnotched][j];
        real   prompt_db;
        check(got.index == want.index && got.flags == want.flags && got.mode == want.mode,
              $sformatf(
              "channel %0d dump %0d: index %0d flags %p, model index %0d flags %p",
              tracks[k].channel,
              j,
              got.index,
              got.flags,
              want.index,
              want.flags
              ));
        for (int t = 0; t < Taps; t++) begin
          check(got.acc[t] == want.acc[t], $sformatf(
                "channel %0d dump %0d tap %0d: (%0d, %0d), model (%0d, %0d)",
                tracks[k].channel,
                j,
                t,
                got.acc[t].i,
                got.acc[t].q,
                want.acc[t].i,
                want.acc[t].q
                ));
        end
        // only integrations that start after the notch has converged count
        if (j == 0 || longint'(tracks[k].hw[j-1].index) < converged_by) continue;
        prompt_db = db(real_power(got.acc[TapPrompt]) / real_power(clean.acc[TapPrompt]));
        $display(
            "channel %0d dump %0d at %0d: prompt %.2f dB from the clean run (%.2f dB without the notches), noise tap %.1f, clean %.1f, without notches %.1f dB",
            tracks[k].channel, j, got.index, prompt_db,
            db(real_power(unnotched.acc[TapPrompt]) / real_power(clean.acc[TapPrompt])),
            db(real_power(got.acc[TapNoise]) + 1.0), db(real_power(clean.acc[TapNoise]) + 1.0),
            db(real_power(unnotched.acc[TapNoise]) + 1.0));
        if (prompt_db * prompt_db > worst_db * worst_db) worst_db = prompt_db;
        prompt_hw += real_power(got.acc[TapPrompt]);
        prompt_clean += real_power(clean.acc[TapPrompt]);
        noise_hw += real_power(got.acc[TapNoise]);
        noise_clean += real_power(clean.acc[TapNoise]);
        noise_unnotched += real_power(unnotched.acc[TapNoise]);
        counted++;
      end
      foreach (tracks[k].want[RunJammed][j]) begin
        if (longint'(tracks[k].want[RunJammed][j].index) < complete) begin
          check(j < tracks[k].hw.size(), $sformatf(
                "channel %0d: model dump %0d missing", tracks[k].channel, j));
        end
      end
    endfunction

    // ========================================================================
    // SEQUENCE
    // ========================================================================
    task automatic run_notch();
      track_t c;
      logic [31:0] data;
      logic [31:0] zero;
      shortint zero_i;
      shortint zero_q;
      longint first;
      longint pub;
      real tone_cycles;
      real estimate;
      real prompt_hw = 0.0;
      real prompt_clean = 0.0;
      real noise_hw = 0.0;
      real noise_clean = 0.0;
      real noise_unnotched = 0.0;
      real worst_db = 0.0;
      int unsigned misses;
      int unsigned counted = 0;

      watchdog_cycles = 3_500_000;
      void'($value$plusargs("tone_offset=%d", tone_offset));
      tone_hz = Doppler + real'(tone_offset);

      u_rf0.set_ppm(Ppm);
      u_rf1.set_ppm(-Ppm);
      check(u_rf0.use_generator(
            {SignalArgs, $sformatf(" --cw freq=%0d,jn=%0d", longint'(tone_hz), ToneJn)}) == 0,
            "band 0 generator");
      clean_generator = nen_gen_dpi_open(SignalArgs);
      check(clean_generator != null, "clean generator");
      clean_position = 0;

      run_cfg[RunJammed] = '0;
      run_cfg[RunJammed].dc_enable = 1'b1;
      run_cfg[RunJammed].dc_shift = 5'd12;
      run_cfg[RunJammed].notch[0] = '{
          enable: 1'b1,
          pole_shift: 3'(NotchPole),
          step_shift: 5'(Notch0Step)
      };
      run_cfg[RunJammed].notch[1] = '{
          enable: 1'b1,
          pole_shift: 3'(NotchPole),
          step_shift: 5'(Notch1Step)
      };
      run_cfg[RunJammed].gain = 8'd32;
      run_cfg[RunJammed].agc_window = 24'd4096;
      run_cfg[RunClean] = run_cfg[RunJammed];
      run_cfg[RunUnnotched] = run_cfg[RunJammed];
      run_cfg[RunUnnotched].notch = '0;
      for (int r = 0; r < int'(Runs); r++) begin
        run_fe[r]   = nen_model_fe_new();
        run_ring[r] = nen_model_ring_new();
        run_loop[r] = nen_model_loop_new();
        model_fe_commit(run_fe[r], run_cfg[r]);
      end

      // PRN 5 on channel 0 with the host's NCO, and on channel 13 with its loops closed
      c.channel = 0;
      c.cfg = band0_cfg(ca_code(14'h0101), ModeVector, 1, StartBlock);
      tracks.push_back(c);
      c.channel = 13;
      c.cfg = band0_cfg(ca_code(14'h0101), ModeScalar, 1, StartBlock);
      tracks.push_back(c);

      core_up();
      fe_setup(0, run_cfg[RunJammed], 1'b1);
      ring_setup(0, 16);
      foreach (tracks[k]) begin
        if (tracks[k].cfg.mode != ModeVector) begin
          tracks[k].coef = make_coef(1575.42e6, 1.0e-3);
          write_coef(tracks[k].channel, tracks[k].coef, 1'b1);
        end
        stage_channel(tracks[k].cfg);
        commit_to(tracks[k].channel, CommitStart, 1);
      end

      u_rf0.release_reset();
      $display("[cycle %0d] band 0 running, tone %0d Hz above the carrier", cycle, tone_offset);
      repeat (2000) @(posedge clk);
      rd(band_reg(0, RegFeDropped), data);
      first = longint'(data);
      run_fed = first;

      // CONVERGENCE
      // Both notches start with the first entry, so notch 0 must report convergence once the
      // bound of the front-end chapter has passed, and its zero must sit on the tone.
      wait_band_index(0, first + ConvergenceBound + 64);
      rd(band_reg(0, RegFeNotchStatus), data);
      check(data[0], $sformatf(
            "notch 0 not converged %0d samples after its start", u_rf0.index - first));
      rd(band_reg(0, RegFeNotch0Zero), zero);
      zero_i = shortint'(zero[15:0]);
      zero_q = shortint'(zero[31:16]);
      tone_cycles = tone_hz / (SampleRate * (1.0 + Ppm * 1.0e-6));
      estimate = $atan2(real'(zero_q), real'(zero_i)) / (2.0 * 3.141592653589793);
      $display(
          "[cycle %0d] notch 0 converged by sample %0d: zero (%0d, %0d), %.0f Hz against %.0f Hz",
          cycle, u_rf0.index - first, zero_i, zero_q,
          estimate * SampleRate * (1.0 + Ppm * 1.0e-6), tone_hz);
      check(estimate > tone_cycles - 1.0e-4 && estimate < tone_cycles + 1.0e-4, $sformatf(
            "notch 0 frequency %.6f cycles per sample, tone %.6f", estimate, tone_cycles));

      wait_band_index(0, RunSamples);
      $display("[cycle %0d] reading records", cycle);

      // one consistent set of statistics through the snapshot
      wr(band_reg(0, RegFeSnapshot), 32'h1);
      rd(band_reg(0, RegFeNotchStatus), data);
      check(data[0], "notch 0 lost convergence");
      rd(band_reg(0, RegFeNotch0Zero), zero);
      rd(band_reg(0, RegFeNotch0WeightI), data);
      check(data[31:16] == zero[15:0], $sformatf("notch 0 weight I %h, zero %h", data, zero));
      check(data != 32'h7fff_ffff && data != 32'h8000_0000, "notch 0 weight saturated");
      rd(band_reg(0, RegFeNotch0WeightQ), data);
      check(data[31:16] == zero[31:16], $sformatf("notch 0 weight Q %h, zero %h", data, zero));
      rd(band_reg(0, RegFeNotch1WeightI), data);
      check(data != 32'h7fff_ffff && data != 32'h8000_0000, "notch 1 weight saturated");
      rd(band_reg(0, RegFeNotch1WeightQ), data);
      check(data != 32'h7fff_ffff && data != 32'h8000_0000, "notch 1 weight saturated");
      rd(band_reg(0, RegFeGaps), data);
      check(data == 0, $sformatf("%0d gaps", data));
      rd(band_reg(0, RegRingOverruns), data);
      check(data == 0, $sformatf("%0d ring overruns", data));
      wr(band_reg(0, RegFeSnapshot), 32'h0);

      rd(band_reg(0, RegBandPublishedLo), data);
      pub = longint'(data);
      read_dumps();

      run_feed((pub + 1) * 512);
      foreach (tracks[k]) begin
        for (int r = 0; r < int'(Runs); r++) run_model(k, r, (pub + 1) * 512);
        compare(k, (pub - 4) * 512, first + ConvergenceBound, prompt_hw, prompt_clean, noise_hw,
                noise_clean, noise_unnotched, worst_db, counted);
      end
      check(counted >= 6, $sformatf("only %0d whole dumps after convergence", counted));
      $display(
          "over %0d dumps: prompt %.2f dB (worst dump %.2f dB) and noise tap %.2f dB from the clean run, noise tap %.2f dB without the notches",
          counted, db(prompt_hw / prompt_clean), worst_db, db(noise_hw / noise_clean),
          db(noise_unnotched / noise_clean));

      // every margin is reported before the verdict
      misses = 0;
      margin(db(prompt_hw / prompt_clean) > -PromptMarginDb &&
             db(prompt_hw / prompt_clean) < PromptMarginDb, "prompt power not recovered", misses);
      margin(worst_db > -DumpMarginDb && worst_db < DumpMarginDb,
             "a dump's prompt power off by more than the margin", misses);
      margin(db(noise_hw / noise_clean) < NoiseMarginDb, "noise tap above the clean run", misses);
      margin(db(noise_unnotched / noise_clean) > UnnotchedNoiseDb,
             "the tone does not reach the correlators without the notches", misses);
      check(misses == 0, $sformatf("%0d margins missed", misses));
      $display("%0d records", records_read[0]);
    endtask

    initial begin
      wait (scenario == ScenarioNotch);
      run_notch();
      finish_scenario();
    end
  end
