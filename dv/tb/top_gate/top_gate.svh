  // SHORT CODES ON BOTH BANDS FOR THE GATE-LEVEL RUN
  if (1) begin : g_gate
    import nen_model_acq_dpi::*;

    localparam real CodeRate = 10.23e6;
    localparam int unsigned MemoryWord = 16;  // code RAM word of the band-1 code
    localparam string MemoryChips = "0100111";
    localparam longint BlockEnd = 1024;  // both channels start on block 0 and run through block 1
    localparam int unsigned PublishPolls = 4_000;
    localparam int unsigned RecordPolls = 2_000;
    localparam int unsigned SettleCycles = 100;

    // C/A signal on band 0 for the acquisition job, searched in blocks 1 to 3
    localparam int Prn = 5;
    localparam real CaDoppler = 2500.0;
    localparam real CaBinStep = 20_000.0;
    localparam int CaBins = 3;
    localparam longint CaptureBlock = 1;
    localparam logic [31:0] ResampleStep = 32'hF000_0000;  // 45 points per us
    localparam int AcqRing = 2;
    localparam int AcqRingLog2 = 12;
    localparam int unsigned JobPolls = 2_000;

    typedef struct {
      int         band;
      code_cfg_t  code;
      chan_mode_e mode;
      real        ppm;
      real        carrier_hz;
      real        doppler;
      real        code_phase;  // chips at index 0
    } signal_t;

    signal_t signals[Bands];

    // ========================================================================
    // CODES
    // ========================================================================
    // 1 + x^2 + x^3 on G1 alone, seven chips a period. The memory code is the same sequence
    // reversed.
    function automatic code_cfg_t lfsr_code();
      code_cfg_t code = '0;
      code.source = CodeLfsr;
      code.g1_feedback = 14'h0006;
      code.g1_output = 14'h0004;
      code.g1_init = 14'h0007;
      code.length = 16'd7;
      return code;
    endfunction

    function automatic code_cfg_t memory_code();
      code_cfg_t code = '0;
      code.source = CodeMemory;
      code.memory_base = CodeRamAddrWidth'(MemoryWord);
      code.length = 16'(MemoryChips.len());
      return code;
    endfunction

    function automatic string model_chips(code_cfg_t code);
      string chips = "";
      for (int j = 0; j < int'(code.length); j++)
      chips = {chips, (model_code_chip(code, 1'b0, j) != 0) ? "1" : "0"};
      return chips;
    endfunction

    task automatic load_memory_code();
      logic [63:0] word = '0;
      logic [31:0] data;
      for (int j = 0; j < MemoryChips.len(); j++) word[j] = MemoryChips[j] == "1";
      wr(ChanBlock + CodeWindow + 8 * MemoryWord, word[31:0]);
      wr(ChanBlock + CodeWindow + 8 * MemoryWord + 4, word[63:32]);
      nen_model_code_ram_write(MemoryWord, word);
      rd(ChanBlock + CodeWindow + 8 * MemoryWord, data);
      check(data == word[31:0], $sformatf("code word %0d low reads %h", MemoryWord, data));
      rd(ChanBlock + CodeWindow + 8 * MemoryWord + 4, data);
      check(data == word[63:32], $sformatf("code word %0d high reads %h", MemoryWord, data));
    endtask

    // ========================================================================
    // CHANNELS
    // ========================================================================
    function automatic real sample_rate_of(signal_t s);
      return SampleRate * (1.0 + s.ppm * 1.0e-6);
    endfunction

    function automatic real chips_per_sample(signal_t s);
      return CodeRate * (1.0 + s.doppler / s.carrier_hz) / sample_rate_of(s);
    endfunction

    // Start state from the generator's truth at index 0. With a start chip below WindowBehind the
    // window's first chip lies in the previous period.
    function automatic chan_cfg_t start_cfg(signal_t s);
      chandle generator = (s.band == 0) ? u_rf0.generator : u_rf1.generator;
      real chips = nen_gen_dpi_code_phase(generator, 0, 0);
      real cycles = nen_gen_dpi_carrier_phase(generator, 0, 0);
      int length = int'(s.code.length);
      real position = chips - real'(length) * $floor(chips / real'(length));
      chan_cfg_t cfg = '0;
      cfg.code = s.code;
      default_taps(cfg);
      cfg.mode = s.mode;
      cfg.int_periods = IntPeriodsWidth'(1);
      cfg.first_dump_epoch = 32'd1;
      cfg.carr_step = CarrPhaseWidth'(longint'(s.doppler / sample_rate_of(s) * 4294967296.0));
      cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
      cfg.code_step = CodeFracWidth'(longint'(chips_per_sample(s) * 281474976710656.0));
      cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
      cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
      cfg.start_block = '0;
      cfg.code_state = model_start_state(cfg);
      return cfg;
    endfunction

    // The loop gains are those of a 1 ms loop, so every term of the engine is nonzero. The code aid
    // follows the chip rate.
    task automatic start_signal(int channel, signal_t s, output int k);
      loop_coef_t coef = make_coef(s.carrier_hz, 1.0e-3);
      coef.code_aid = make_gain(CodeRate / s.carrier_hz, 48);
      start_track(channel, start_cfg(s), k);
      write_coef(channel, coef, 1'b1);
      model_loop_coef(loop_model, channel, coef);
      chans[k].coef = coef;
    endtask

    // ========================================================================
    // RECORDS
    // ========================================================================
    // Every whole period of blocks 0 and 1 dumped, one period apart, and from the second dump on
    // the prompt above the other taps (+trace prints the tap powers).
    function automatic void dump_shape(int k, signal_t s);
      real period = real'(s.code.length) / chips_per_sample(s);
      check(chans[k].matched >= int'($floor(real'(BlockEnd) / period)) - 1, $sformatf(
            "channel %0d: %0d dumps in blocks 0 and 1, one every %.2f samples", chans[k].channel,
            chans[k].matched, period));
      for (int d = 1; d < chans[k].dump_index.size(); d++) begin
        longint step = chans[k].dump_index[d] - chans[k].dump_index[d-1];
        check(real'(step) > period - 2.0 && real'(step) < period + 2.0, $sformatf(
              "channel %0d: dumps at %0d and %0d, %.2f samples apart expected", chans[k].channel,
              chans[k].dump_index[d-1], chans[k].dump_index[d], period));
      end
    endfunction

    // Dumps after the first period of block 1 must be valid, with a nonzero prompt Q and early and
    // late powers apart, so that each discriminator of the loop engine has a nonzero input.
    function automatic void block_one(int k, signal_t s, dump_t dumps[$]);
      real period = real'(s.code.length) / chips_per_sample(s);
      int valid = 0;
      int moving = 0;
      foreach (dumps[j]) begin
        dump_t d = dumps[j];
        if (real'(d.index) < 512.0 + period) continue;
        check(d.flags.valid && !d.flags.overflow, $sformatf("channel %0d dump at %0d flags %p",
                                                            chans[k].channel, d.index, d.flags));
        valid++;
        if (d.acc[TapPrompt].q != 0 && power(d.acc[TapEarly]) != power(d.acc[TapLate])) moving++;
      end
      check(valid >= int'($floor(512.0 / period)) - 1 && moving == valid, $sformatf(
            "channel %0d: %0d valid dumps in block 1, %0d with nonzero discriminator inputs",
            chans[k].channel, valid, moving));
    endfunction

    // The host memory dumps through a loop model of their own. The dumps match the model, so its
    // updates are the ones the hardware applied.
    function automatic void replay_loop(int k, dump_t dumps[$], output int moves,
                                        output longint largest);
      chandle replay = nen_model_loop_new();
      loop_update_t u;
      moves = 0;
      largest = 0;
      model_loop_coef(replay, chans[k].channel, chans[k].coef);
      nen_model_loop_commit(replay, chans[k].channel, chans[k].generation);
      foreach (dumps[j]) begin
        longint carr;
        check(model_loop_dump(replay, dumps[j], u) == 1, $sformatf(
              "channel %0d: no replayed update for the dump at %0d", chans[k].channel,
              dumps[j].index));
        carr = longint'(u.carr_correction);
        if (carr < 0) carr = -carr;
        if (carr > largest) largest = carr;
        if (u.carr_correction != 0 || u.code_correction != 0) moves++;
      end
    endfunction

    function automatic void on_signal(int channel, dump_t dumps[$]);
      foreach (dumps[j]) begin
        dump_t d = dumps[j];
        longint prompt = power(d.acc[TapPrompt]);
        if ($test$plusargs("trace"))
          $display("  ch %0d dump at %0d flags %p: E %0d P %0d L %0d N %0d", channel, d.index,
                   d.flags, power(d.acc[TapEarly]), prompt, power(d.acc[TapLate]),
                   power(d.acc[TapNoise]));
        if (j == 0) continue;
        check(prompt > 4 * power(d.acc[TapNoise]) && prompt > power(d.acc[TapEarly]) &&
              prompt > power(d.acc[TapLate]), $sformatf(
              "channel %0d dump at %0d: prompt power %0d not above early %0d, late %0d, noise %0d",
              channel, d.index, prompt, power(d.acc[TapEarly]), power(d.acc[TapLate]),
              power(d.acc[TapNoise])));
      end
    endfunction

    function automatic void trace_taps(int k);
      foreach (chans[k].hw[j]) begin
        string line = $sformatf("  ch %0d at %0d:", chans[k].channel, chans[k].hw[j].index);
        for (int t = 0; t < Taps; t++) line = {line, $sformatf(" (%0d, %0d)", chans[k].hw[j].acc[t].i,
                                                                chans[k].hw[j].acc[t].q)};
        if (j < chans[k].want.size()) begin
          line = {line, $sformatf(" model at %0d:", chans[k].want[j].index)};
          for (int t = 0; t < Taps; t++) line = {line, $sformatf(" (%0d, %0d)", chans[k].want[j].acc[t].i,
                                                                  chans[k].want[j].acc[t].q)};
        end
        $display("%s", line);
      end
    endfunction

    // ========================================================================
    // ACQUISITION
    // ========================================================================
    function automatic real point_rate();
      return real'(ResampleStep) / 4294967296.0 * SampleRate;
    endfunction

    function automatic int unsigned per_point(real hz);
      return 32'(longint'(hz / (point_rate() * (1.0 + signals[0].ppm * 1.0e-6)) * 4294967296.0));
    endfunction

    function automatic real chips_per_point();
      return ChipRate * (1.0 + CaDoppler / signals[0].carrier_hz) /
          (point_rate() * (1.0 + signals[0].ppm * 1.0e-6));
    endfunction

    // C/A code phase at the first sample of a block, within the period
    function automatic real ca_phase_at(longint block);
      real chips = nen_gen_dpi_code_phase(u_rf0.generator, 1, u_rf0.reset_buffer_base + block * 512);
      return chips - 1023.0 * $floor(chips / 1023.0);
    endfunction

    // One coherent block of 1,024 points, with the replica started on the first whole chip of the
    // signal and the middle bin on its Doppler.
    function automatic acq_job_t ca_job();
      acq_job_t j;
      code_cfg_t code = ca_code(ca_taps(Prn));
      j = '{default: 0};
      j.tag = 'h7A;
      j.band = 0;
      j.capture = 0;
      j.block = CaptureBlock;
      j.resample_step = ResampleStep;
      j.requant_shift = 0;
      j.log2_points = 10;
      j.coherent = 1;
      j.noncoherent = 1;
      j.source = 0;
      j.g1_feedback = code.g1_feedback;
      j.g1_output = code.g1_output;
      j.g1_init = code.g1_init;
      j.g1_restart = code.g1_restart;
      j.g2_feedback = code.g2_feedback;
      j.g2_output = code.g2_output;
      j.g2_init = code.g2_init;
      j.g2_restart = code.g2_restart;
      j.length = 1023;
      j.start_chip = (int'($floor(ca_phase_at(CaptureBlock))) + 1) % 1023;
      j.code_step = 32'(longint'(chips_per_point() * 4294967296.0 + 0.5));
      j.doppler_start = per_point(CaDoppler - CaBinStep);
      j.doppler_step = per_point(CaBinStep);
      j.bin_count = CaBins;
      j.threshold = 16'd896;  // 3.5
      return j;
    endfunction

    task automatic push_job(acq_job_t j);
      wr(AcqBlock + RegAcqJobCtrl, {
         4'(j.requant_shift),
         6'(j.noncoherent),
         6'(j.coherent),
         4'(j.log2_points),
         1'(j.half),
         2'(j.capture),
         1'(j.band),
         8'(j.tag)
         });
      wr(AcqBlock + RegAcqJobBlockLo, j.block[31:0]);
      wr(AcqBlock + RegAcqJobBlockHi, 32'(j.block[54:32]));
      wr(AcqBlock + RegAcqMixStep, j.mix_step);
      wr(AcqBlock + RegAcqResampleStep, j.resample_step);
      wr(AcqBlock + RegAcqCodeStep, j.code_step);
      wr(AcqBlock + RegAcqDopplerStart, j.doppler_start);
      wr(AcqBlock + RegAcqDopplerStep, j.doppler_step);
      wr(AcqBlock + RegAcqSearch, {16'(j.threshold), 9'b0, 7'(j.bin_count)});
      wr(AcqBlock + RegAcqStartChip, 32'(16'(j.start_chip)));
      wr(AcqBlock + RegAcqCodeG1Taps, {2'b0, 14'(j.g1_output), 2'b0, 14'(j.g1_feedback)});
      wr(AcqBlock + RegAcqCodeG1Init, {16'(j.g1_restart), 2'b0, 14'(j.g1_init)});
      wr(AcqBlock + RegAcqCodeG2Taps, {2'b0, 14'(j.g2_output), 2'b0, 14'(j.g2_feedback)});
      wr(AcqBlock + RegAcqCodeG2Init, {16'(j.g2_restart), 2'b0, 14'(j.g2_init)});
      wr(AcqBlock + RegAcqCodeLength, {1'(j.source), 3'b0, 12'(j.memory_base), 16'(j.length)});
      wr(AcqBlock + RegAcqPush, 32'h0);
    endtask

    // Every record of the job bit-exact against the model, except the sequence numbers and the
    // search cycles, which the model does not keep. The result must be a valid detection in the
    // middle bin within one chip of the generated code phase.
    task automatic check_job(acq_job_t job);
      logic [31:0] data;
      longint pub;
      int count;
      int polls = 0;
      record_t got;
      record_t want;
      record_t mask;
      real lag_real;
      int lag_expected;
      int lag_error;
      int lags = 1 << job.log2_points;
      int tolerance = int'(1.0 / chips_per_point() + 0.5);

      do begin
        rd(AcqBlock + RegAcqJobsDone, data);
        check(++polls < JobPolls, "acquisition job never done");
      end while (data == 0);
      check(data == 1, $sformatf("%0d acquisition jobs done", data));

      published(0, pub);
      feed(0, (pub + 1) * 512);
      check(nen_acq_dpi_ring_copy(0, ring_model[0], CaptureBlock, pub) == 0, $sformatf(
            "front-end model ring no longer holds blocks %0d to %0d", CaptureBlock, pub));
      model_job(job);
      count = nen_acq_dpi_expect(StatusDone, CaptureBlock);
      check(count == (int'(job.bin_count) + 5) / 6 + 1, $sformatf("model gives %0d records",
                                                                  count));
      check(nen_acq_dpi_result(ResultFftWraps) == 0 && nen_acq_dpi_result(ResultCoherentWraps) == 0
            && nen_acq_dpi_result(ResultPowerWraps) == 0, "the model's acquisition sums wrapped");

      polls = 0;
      do begin
        rd(ring_reg(AcqRing, RegRingWrPtr), data);
        check(++polls < RecordPolls, $sformatf("acquisition ring write pointer %h", data));
      end while (data < 32'(64 * count));
      check(data == 32'(64 * count), $sformatf("acquisition ring holds %0d bytes, %0d records",
                                               data, count));
      for (int r = 0; r < count; r++) begin
        for (int beat = 0; beat < RecordBeats; beat++) begin
          got[beat] = u_mem.read_beat(RingBase[AcqRing] + 64 * r + 16 * beat);
          want[beat][63:0] = nen_acq_dpi_record_word(r, beat, 0);
          want[beat][127:64] = nen_acq_dpi_record_word(r, beat, 1);
        end
        mask = '1;
        mask[0][31:16] = '0;
        if (r == count - 1) mask[2][95:64] = '0;
        check(got[0][31:16] == 16'(r), $sformatf("acquisition record %0d has sequence %0d", r,
                                                 got[0][31:16]));
        check((got & mask) == (want & mask), $sformatf(
              "acquisition record %0d:\n  seen     %032h %032h %032h %032h\n  expected %032h %032h %032h %032h",
              r,
              got[0],
              got[1],
              got[2],
              got[3],
              want[0],
              want[1],
              want[2],
              want[3]
              ));
        records_read[AcqRing]++;
      end

      check(got[0][7:0] == 8'h05 && got[0][15:8] == 8'(job.tag) && got[0][50:48] == 3'd0 &&
            got[0][32] == 1'b1 && got[0][54] == 1'b1, $sformatf(
            "result header %h: a valid Done result expected", got[0]));
      check(got[0][127:64] == 64'(CaptureBlock * 512), $sformatf("result index %0d",
                                                                 got[0][127:64]));
      check(nen_acq_dpi_result(ResultDetected) != 0 && got[0][51] == 1'b1,
            "C/A signal not detected");
      lag_real = real'(job.start_chip) - ca_phase_at(CaptureBlock);
      lag_real = lag_real - 1023.0 * $floor(lag_real / 1023.0);
      lag_expected = int'($floor(lag_real / chips_per_point() - 0.5)) % lags;
      lag_error = (int'(got[1][50:38]) - lag_expected) % lags;
      if (lag_error > lags / 2) lag_error -= lags;
      if (lag_error < -lags / 2) lag_error += lags;
      check(int'(got[1][57:51]) == CaBins / 2 && lag_error >= -tolerance && lag_error <= tolerance,
            $sformatf("peak at bin %0d lag %0d, bin %0d lag %0d expected", got[1][57:51],
                      got[1][50:38], CaBins / 2, lag_expected));
      $display("acquisition job %h: %0d records bit-exact, peak at bin %0d lag %0d (generated lag %0d), %0d search cycles",
               job.tag, count, got[1][57:51], got[1][50:38], lag_expected, got[2][95:64]);
    endtask

    // ========================================================================
    // SEQUENCE
    // ========================================================================
    task automatic run_gate();
      string args;
      int k;
      int expected = 0;
      int unsigned polls;
      logic [31:0] data;
      longint block;
      acq_job_t job;

      watchdog_cycles = 60_000;

      // Band 0: the LFSR code, tracked in scalar mode. Band 1: the memory code, tracked in hybrid
      // mode. Both at 10.23 Mchip/s, so each channel dumps every 33 samples. The start chips are 6,
      // or 2 and 1 with +window_wrap.
      signals[0] = '{0, lfsr_code(), ModeScalar, 100.0, 1575.42e6, 1300.0, 6.4};
      signals[1] = '{1, memory_code(), ModeHybrid, -100.0, 1176.45e6, -1100.0, 6.2};
      if ($test$plusargs("window_wrap")) begin
        signals[0].code_phase = 2.6;
        signals[1].code_phase = 1.3;
      end
      u_rf0.set_ppm(signals[0].ppm);
      u_rf1.set_ppm(signals[1].ppm);
      for (int b = 0; b < Bands; b++) begin
        signal_t s = signals[b];
        string chips = (b == 0) ? model_chips(s.code) : MemoryChips;
        args = $sformatf(
            "--seed %0d --ppm %f --mem cn0=80,dopp=%f,code=%f,chiprate=%f,carrier=%f,chips=%s",
            61 + b, s.ppm, s.doppler, s.code_phase, CodeRate, s.carrier_hz, chips);
        if (b == 0) args = {args, $sformatf(" --ca prn=%0d,cn0=70,dopp=%f,code=417.3", Prn, CaDoppler)};
        check(((b == 0) ? u_rf0.use_generator(args) : u_rf1.use_generator(args)) == 0,
              $sformatf("band %0d generator", b));
        fe_cfg[b] = '0;
        fe_cfg[b].gain = 8'd32;
      end
      fe_cfg[0].dc_enable = 1'b1;
      fe_cfg[0].dc_shift = 5'd12;
      model_init();
      nen_acq_dpi_ring_clear();
      nen_acq_dpi_reset();
      nen_acq_dpi_limits(int'(CFG.fft_max_points), int'(CFG.snapshot_samples));

      // Both bands run as soon as the front ends hold their settings. The channels start on
      // block 0 while it fills, which leaves the host about 3,800 cycles.
      core_up();
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      ring_setup(0, 16);
      ring_setup(AcqRing, AcqRingLog2);
      fork
        u_rf0.release_reset();
        u_rf1.release_reset();
      join
      load_memory_code();
      check(model_chips(signals[1].code) == MemoryChips, "model reads another memory code");
      for (int b = 0; b < Bands; b++) begin
        start_signal(b * BandChannels, signals[b], k);
        check(chans[k].band == b, $sformatf("channel %0d is not on band %0d", chans[k].channel, b));
        check((chans[k].cfg.code_chip < WindowBehind) == $test$plusargs("window_wrap"), $sformatf(
              "channel %0d starts on chip %0d", chans[k].channel, chans[k].cfg.code_chip));
      end
      // The write side of each FIFO drops the first few entries while the read side leaves its
      // reset, so block 0 begins with overflow samples and the first dump of each channel is invalid.
      for (int b = 0; b < Bands; b++) begin
        rd(band_reg(b, RegFeDropped), data);
        first_index[b] = longint'(data);
        fed[b] = first_index[b];
        check(data < 512, $sformatf("band %0d: first entry %0d lies past block 0", b, data));
        rd(band_reg(b, RegFeCfgIndexLo), data);
        check(longint'(data) == first_index[b], $sformatf(
              "band %0d: settings taken at %0d, first entry %0d", b, data, first_index[b]));
      end
      $display("[cycle %0d] channels 0 and %0d started on block 0 at chips %0d and %0d", cycle,
               BandChannels, chans[0].cfg.code_chip, chans[1].cfg.code_chip);

      // acquisition job on block 1
      job = ca_job();
      model_job(job);
      check(nen_acq_dpi_job_legal() != 0, "the model calls the acquisition job illegal");
      push_job(job);
      rd(AcqBlock + RegAcqStatus, data);
      check(data[3] == 1'b1 && data[15:8] == 8'(job.tag), $sformatf(
            "acquisition status %h after the push", data));

      // block 1 published on both bands
      for (int b = 0; b < Bands; b++) begin
        polls = 0;
        do begin
          published(b, block);
          check(++polls < PublishPolls, $sformatf("band %0d never published block 1", b));
        end while (block == '1 || block < 1);
        check(block == 1, $sformatf("band %0d published block %0d after block 0", b, block));
        feed(b, BlockEnd);
      end

      // every dump that the model closes in blocks 0 and 1 in host memory, and none beyond them
      foreach (chans[j]) begin
        model_run(j, BlockEnd);
        chans[j].complete = BlockEnd;
        expected += chans[j].want.size();
      end
      polls = 0;
      do begin
        rd(ring_reg(0, RegRingWrPtr), data);
        check(++polls < RecordPolls, $sformatf("%0d of %0d dump records written", data / 64,
                                               expected));
      end while (data / 64 < expected);
      repeat (SettleCycles) @(posedge clk);
      read_ring(0);
      foreach (chans[j]) begin
        dump_t dumps[$] = chans[j].hw;
        int moves;
        longint largest;
        if ($test$plusargs("trace")) trace_taps(j);
        finish_track(j);
        dump_shape(j, signals[chans[j].band]);
        on_signal(chans[j].channel, dumps);
        block_one(j, signals[chans[j].band], dumps);
        replay_loop(j, dumps, moves, largest);
        check(moves > 0, $sformatf("channel %0d: no loop update with a nonzero correction",
                                   chans[j].channel));
        $display("channel %0d (band %0d, %s): %0d dumps bit-exact, %0d loop updates nonzero, largest carrier correction %0d",
                 chans[j].channel, chans[j].band, chans[j].cfg.mode.name(), chans[j].matched,
                 moves, largest);
      end
      check(records_read[0] == expected, $sformatf("%0d records read, model has %0d",
                                                   records_read[0], expected));

      check_job(job);

      for (int b = 0; b < Bands; b++) check_band_clean(b);
      rd(RegRingDropped, data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      rd(ChanBlock + RegLoopStale, data);
      check(data == 0, $sformatf("%0d stale loop dumps", data));
      rd(ChanBlock + RegChanIntStatus, data);
      check(data[3:0] == 0, $sformatf("band events %h: no time loss or overrun expected", data[3:0]));
      $display("gate run: %0d dump records and %0d acquisition records bit-exact, %0d cycles (%.2f us) after reset",
               records_read[0], records_read[AcqRing], run_cycle,
               real'(run_cycle) * CorePeriodPs / 1.0e6);
    endtask

    initial begin
      wait (scenario == ScenarioGate);
      run_gate();
      finish_scenario();
    end
  end
