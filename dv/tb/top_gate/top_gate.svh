  // SHORT CODES ON BOTH BANDS FOR THE GATE-LEVEL RUN
  if (1) begin : g_gate
    localparam real CodeRate = 10.23e6;
    localparam int unsigned MemoryWord = 16;  // code RAM word of the band-1 code
    localparam string MemoryChips = "0100111";
    localparam longint BlockEnd = 512;  // both channels start on block 0
    localparam int unsigned PublishPolls = 2_000;
    localparam int unsigned RecordPolls = 2_000;
    localparam int unsigned SettleCycles = 100;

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
    // Every whole period of block 0 dumped, one period apart, and from the second dump on the
    // prompt above the other taps (+trace prints the tap powers).
    function automatic void dump_shape(int k, signal_t s);
      real period = real'(s.code.length) / chips_per_sample(s);
      check(chans[k].matched >= int'($floor(real'(BlockEnd) / period)) - 1, $sformatf(
            "channel %0d: %0d dumps in block 0, one every %.2f samples", chans[k].channel,
            chans[k].matched, period));
      for (int d = 1; d < chans[k].dump_index.size(); d++) begin
        longint step = chans[k].dump_index[d] - chans[k].dump_index[d-1];
        check(real'(step) > period - 2.0 && real'(step) < period + 2.0, $sformatf(
              "channel %0d: dumps at %0d and %0d, %.2f samples apart expected", chans[k].channel,
              chans[k].dump_index[d-1], chans[k].dump_index[d], period));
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
    // SEQUENCE
    // ========================================================================
    task automatic run_gate();
      string args;
      int k;
      int expected = 0;
      int unsigned polls;
      logic [31:0] data;
      logic [31:0] status[Bands];

      watchdog_cycles = 40_000;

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
        check(((b == 0) ? u_rf0.use_generator(args) : u_rf1.use_generator(args)) == 0,
              $sformatf("band %0d generator", b));
        fe_cfg[b] = '0;
        fe_cfg[b].gain = 8'd32;
      end
      fe_cfg[0].dc_enable = 1'b1;
      fe_cfg[0].dc_shift = 5'd12;
      model_init();

      // Both bands run as soon as the front ends hold their settings. The channels start on
      // block 0 while it fills, which leaves the host about 3,800 cycles.
      core_up();
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      ring_setup(0, 16);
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

      // block 0 published on both bands
      polls = 0;
      do begin
        for (int b = 0; b < Bands; b++) rd(band_reg(b, RegBandStatus), status[b]);
        check(++polls < PublishPolls, "block 0 never published");
      end while (!(status[0][0] && status[1][0]));
      for (int b = 0; b < Bands; b++) begin
        longint block;
        published(b, block);
        check(block == 0, $sformatf("band %0d published block %0d first", b, block));
        feed(b, BlockEnd);
      end

      // every dump that the model closes in block 0 in host memory, and none beyond it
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
        if ($test$plusargs("trace")) trace_taps(j);
        finish_track(j);
        dump_shape(j, signals[chans[j].band]);
        on_signal(chans[j].channel, dumps);
        $display("channel %0d (band %0d, %s): %0d dumps bit-exact", chans[j].channel,
                 chans[j].band, chans[j].cfg.mode.name(), chans[j].matched);
      end
      check(records_read[0] == expected, $sformatf("%0d records read, model has %0d",
                                                   records_read[0], expected));

      for (int b = 0; b < Bands; b++) check_band_clean(b);
      rd(RegRingDropped, data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      rd(ChanBlock + RegLoopStale, data);
      check(data == 0, $sformatf("%0d stale loop dumps", data));
      rd(ChanBlock + RegChanIntStatus, data);
      check(data[3:0] == 0, $sformatf("band events %h: no time loss or overrun expected", data[3:0]));
      $display("gate run: %0d dump records bit-exact, %0d cycles (%.2f us) after reset", records_read[0],
               run_cycle, real'(run_cycle) * CorePeriodPs / 1.0e6);
    endtask

    initial begin
      wait (scenario == ScenarioGate);
      run_gate();
      finish_scenario();
    end
  end
