  // 14-STAGE PAIRS, SECONDARY CODES, SUBCARRIER, FLL AND SECOND-ORDER LOOPS
  if (1) begin : g_codes
    localparam longint RunSamples = 120_000;  // band-0 samples before the last read
    localparam longint StartBlock = 4;
    localparam int unsigned PollCycles = 60_000;
    localparam int unsigned MinDumps = 4;  // per track, the first one partial

    // code RAM words
    localparam int unsigned Nh10Word = 300;
    localparam int unsigned Cs25Word = 301;
    localparam int unsigned E1Word = 320;

    // Neuman-Hofman 10 of L5 I5 and a 25-chip E1-C secondary code, first chip first
    localparam string Nh10 = "0000110101";
    localparam string Cs25 = "0011100000001010110110010";

    localparam real L1Hz = 1575.42e6;
    localparam real L5Hz = 1176.45e6;
    localparam real E1ChipRate = 1.023e6;
    localparam real PairChipRate = 2.046e6;
    localparam real L5ChipRate = 10.23e6;

    // Channel 55 starts 400 Hz off its signal and must recover at least half of it by the end.
    localparam int unsigned PullChannel = 55;
    localparam real PullOffset = -400.0;

    typedef struct {
      int        band;
      int        signal;     // generator signal of its band
      code_cfg_t code;
      real       chip_rate;
      real       carrier_hz;
      real       doppler;
    } signal_t;

    typedef struct {
      int         channel;
      int         signal;
      chan_mode_e mode;
      int         periods;
      real        code_offset;   // chips ahead of the signal at the start
      real        carr_offset;   // Hz above the signal's Doppler at the start
      int         pll_order;
      real        pll_hz;
      real        fll_hz;        // 0 is no FLL assist
      bit         four_quadrant;
      int         dll_order;
      real        dll_hz;
    } plan_t;

    signal_t signals[$];
    int unsigned pulls_checked;

    // ========================================================================
    // CODES
    // ========================================================================
    // 14-stage pairs on primitive polynomials, truncated, with one register short-cycled
    function automatic code_cfg_t pair_code(logic [13:0] g1_feedback, logic [13:0] g2_feedback,
                                            logic [13:0] g2_output, logic [13:0] g2_init,
                                            int g1_restart, int g2_restart, int length);
      code_cfg_t code = '0;
      code.source = CodeLfsr;
      code.g1_feedback = g1_feedback;
      code.g1_output = 14'h2000;
      code.g1_init = 14'h3FFF;
      code.g1_restart = CodeChipWidth'(g1_restart);
      code.g2_feedback = g2_feedback;
      code.g2_output = g2_output;
      code.g2_init = g2_init;
      code.g2_restart = CodeChipWidth'(g2_restart);
      code.length = CodeChipWidth'(length);
      return code;
    endfunction

    // The register pair stepped here from the code chapter, apart from the model, gives the chips
    // that the generator transmits.
    function automatic string pair_chips(code_cfg_t code);
      logic [13:0] g1 = code.g1_init;
      logic [13:0] g2 = code.g2_init;
      logic [CodeChipWidth-1:0] n1 = '0;
      logic [CodeChipWidth-1:0] n2 = '0;
      string chips = "";
      for (int j = 0; j < int'(code.length); j++) begin
        chips = {chips, ((^(g1 & code.g1_output)) ^ (^(g2 & code.g2_output))) ? "1" : "0"};
        g1 = {g1[12:0], ^(g1 & code.g1_feedback)};
        g2 = {g2[12:0], ^(g2 & code.g2_feedback)};
        n1++;
        n2++;
        if (code.g1_restart != 0 && n1 == code.g1_restart) begin
          g1 = code.g1_init;
          n1 = 0;
        end
        if (code.g2_restart != 0 && n2 == code.g2_restart) begin
          g2 = code.g2_init;
          n2 = 0;
        end
      end
      return chips;
    endfunction

    function automatic string random_chips(int length);
      string chips = "";
      for (int j = 0; j < length; j++) begin
        int unsigned r = next_random();
        chips = {chips, r[16] ? "1" : "0"};
      end
      return chips;
    endfunction

    // Chips go to the code RAM through the host window and to the model's copy, bit 0 first.
    task automatic load_chips(int unsigned base, string chips);
      logic [31:0] data;
      int words = (chips.len() + 63) / 64;
      for (int w = 0; w < words; w++) begin
        logic [63:0] word = '0;
        for (int j = 0; j < 64 && 64 * w + j < chips.len(); j++) word[j] = chips[64*w+j] == "1";
        wr(ChanBlock + CodeWindow + 8 * (base + w), word[31:0]);
        wr(ChanBlock + CodeWindow + 8 * (base + w) + 4, word[63:32]);
        nen_model_code_ram_write(int'(base) + w, word);
      end
      for (int w = 0; w < words; w++) begin
        logic [63:0] word = nen_model_code_ram_read(int'(base) + w);
        rd(ChanBlock + CodeWindow + 8 * (base + w), data);
        check(data == word[31:0], $sformatf("code word %0d low reads %h", base + w, data));
        rd(ChanBlock + CodeWindow + 8 * (base + w) + 4, data);
        check(data == word[63:32], $sformatf("code word %0d high reads %h", base + w, data));
      end
    endtask

    // The model must read the same primary and secondary chips from the configuration.
    function automatic void same_chips(code_cfg_t code, string primary, string secondary);
      int mismatches = 0;
      for (int j = 0; j < primary.len(); j++)
        if (model_code_chip(code, 1'b0, j) != int'(primary[j] == "1")) mismatches++;
      for (int j = 0; j < secondary.len(); j++)
        if (model_code_chip(code, 1'b1, j) != int'(secondary[j] == "1")) mismatches++;
      check(primary.len() == int'(code.length) && secondary.len() == int'(code.secondary_length) &&
            mismatches == 0, $sformatf("%0d chips of the model differ from the generator's",
                                       mismatches));
    endfunction

    // ========================================================================
    // CHANNELS
    // ========================================================================
    // Start state from the generator's truth at the first sample of the start block, moved by the
    // plan's offsets, with the secondary index of the period.
    function automatic chan_cfg_t plan_cfg(plan_t p);
      signal_t s = signals[p.signal];
      chandle generator = (s.band == 0) ? u_rf0.generator : u_rf1.generator;
      real ppm = (s.band == 0) ? u_rf0.ppm : u_rf1.ppm;
      real fs = SampleRate * (1.0 + ppm * 1.0e-6);
      longint first = StartBlock * 512;
      real length = real'(s.code.length);
      real chips = nen_gen_dpi_code_phase(generator, s.signal, first) + p.code_offset;
      real cycles = nen_gen_dpi_carrier_phase(generator, s.signal, first);
      real period = $floor(chips / length);
      real position = chips - length * period;
      chan_cfg_t cfg = '0;
      cfg.code = s.code;
      default_taps(cfg);
      // BOC(1,1) is tracked on its main peak, whose slope changes sign at a third of a chip.
      if (s.code.subcarrier != 0) begin
        cfg.tap_offset[TapEarly] = 10'sd16;
        cfg.tap_offset[TapLate] = -10'sd16;
      end
      cfg.mode = p.mode;
      cfg.int_periods = IntPeriodsWidth'(p.periods);
      cfg.first_dump_epoch = 32'd1;
      cfg.carr_step = CarrPhaseWidth'(longint'((s.doppler + p.carr_offset) / fs * 4294967296.0));
      cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
      cfg.code_step = CodeFracWidth
          '(longint'(s.chip_rate * (1.0 + s.doppler / s.carrier_hz) / fs * 281474976710656.0));
      cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
      cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
      if (s.code.secondary_length != 0)
        cfg.secondary_index = CodeChipWidth'(longint'(period) % longint'(s.code.secondary_length));
      cfg.start_block = block_num_t'(StartBlock);
      cfg.code_state = model_start_state(cfg);
      return cfg;
    endfunction

    // Gains from the loop chapter's table for nominal 48 MS/s. The DLL gains carry the chips per
    // unit of the normalized discriminator, which is 1/12 on the BOC(1,1) main peak at a half-chip
    // early-late spacing.
    function automatic loop_coef_t plan_coef(plan_t p);
      signal_t s = signals[p.signal];
      real t = real'(p.periods) * real'(s.code.length) / s.chip_rate;
      real chips = (s.code.subcarrier != 0) ? 1.0 / 12.0 : 0.5;
      real w;
      loop_coef_t coef = '0;
      if (p.pll_order == 3) begin
        w = p.pll_hz / 0.7845;
        coef.pll_prop = make_gain(2.4 * w / SampleRate, 64);
        coef.pll_vel = make_gain(1.1 * w * w * t / SampleRate, 64);
        coef.pll_acc = make_gain(w * w * w * t * t / SampleRate, 64);
      end else begin
        w = p.pll_hz / 0.53;
        coef.pll_prop = make_gain(1.414 * w / SampleRate, 64);
        coef.pll_vel = make_gain(w * w * t / SampleRate, 64);
      end
      if (p.fll_hz > 0.0) begin
        w = p.fll_hz / 0.53;
        coef.fll_vel = make_gain(1.414 * w / SampleRate, 64);
        coef.fll_acc = make_gain(w * w * t / SampleRate, 64);
        coef.fll_four_quadrant = p.four_quadrant;
      end
      if (p.dll_order == 1) begin
        coef.dll_prop = make_gain(4.0 * p.dll_hz * chips / SampleRate, 66);
      end else begin
        w = p.dll_hz / 0.53;
        coef.dll_prop = make_gain(1.414 * w * chips / SampleRate, 66);
        coef.dll_vel = make_gain(w * w * t * chips / SampleRate, 66);
      end
      coef.code_aid = make_gain(s.chip_rate / s.carrier_hz, 48);
      return coef;
    endfunction

    // The shared start writes the default coefficients, and the plan's set replaces them in
    // hardware and model before the bands run.
    task automatic start_plan(plan_t p);
      int k;
      loop_coef_t coef = plan_coef(p);
      logic [31:0] data;
      start_track(p.channel, plan_cfg(p), k);
      check(chans[k].band == signals[p.signal].band, $sformatf(
            "channel %0d is not on the band of its signal", p.channel));
      check(coef.pll_prop.mant != 0 && coef.pll_vel.mant != 0 &&
            (coef.pll_acc.mant != 0) == (p.pll_order == 3) &&
            (coef.fll_vel.mant != 0 && coef.fll_acc.mant != 0) == (p.fll_hz > 0.0) &&
            coef.dll_prop.mant != 0 && (coef.dll_vel.mant != 0) == (p.dll_order == 2) &&
            coef.code_aid.mant != 0, $sformatf("channel %0d: gains %p", p.channel, coef));
      write_coef(p.channel, coef, 1'b1);
      rd(ChanBlock + RegLoopFlags, data);
      check(data == 32'(coef.fll_four_quadrant), $sformatf("loop flags read %h", data));
      model_loop_coef(loop_model, p.channel, coef);
      chans[k].coef = coef;
    endtask

    // ========================================================================
    // RECORDS
    // ========================================================================
    // From the second dump on the integrations are whole, and the prompt must stand above the
    // other taps.
    function automatic void on_signal(int k);
      foreach (chans[k].hw[j]) begin
        dump_t d = chans[k].hw[j];
        longint prompt = power(d.acc[TapPrompt]);
        if (chans[k].matched + j == 0) continue;
        check(prompt > 4 * power(d.acc[TapNoise]) && prompt > power(d.acc[TapEarly]) &&
              prompt > power(d.acc[TapLate]), $sformatf(
              "channel %0d dump at %0d: prompt power %0d not above early %0d, late %0d, noise %0d",
              chans[k].channel, d.index, prompt, power(d.acc[TapEarly]), power(d.acc[TapLate]),
              power(d.acc[TapNoise])));
      end
    endfunction

    // Every published record is read, checked against the sequence and the taps, and compared with
    // the model run closed-loop to the newest published block.
    task automatic collect();
      read_ring(0);
      foreach (chans[k]) on_signal(k);
      model_catch_up();
    endtask

    // The FLL must pull the carrier: the local correction that the model holds after the last
    // update has removed at least half of the start offset. The model's dumps equal the
    // hardware's, so its corrections are the hardware's.
    function automatic void pull_check(int k, real fs);
      real correction = real'(int'(nen_model_state_field(chans[k].model, StateCc))) /
          4294967296.0 * fs;
      real residual = PullOffset + correction;
      $display("channel %0d: carrier correction %.1f Hz against a start offset of %.1f Hz",
               chans[k].channel, correction, PullOffset);
      check(residual < 0.5 * (-PullOffset) && residual > -0.5 * (-PullOffset), $sformatf(
            "channel %0d: %.1f Hz left of a %.1f Hz start offset", chans[k].channel, residual,
            PullOffset));
      pulls_checked++;
    endfunction

    // ========================================================================
    // SEQUENCE
    // ========================================================================
    task automatic run_codes();
      string e1_chips;
      string pair0_chips;
      string l5a_chips;
      string l5b_chips;
      string args;
      plan_t plans[$];
      signal_t s;
      longint pub[Bands];
      logic [31:0] data;

      watchdog_cycles = 3_000_000;
      u_rf0.set_ppm(100.0);
      u_rf1.set_ppm(-100.0);

      // Band 0: an E1-C-like BOC(1,1) signal from the code RAM with a 25-chip secondary code, and
      // a 14-stage pair at twice the C/A rate. Band 1: two L5-like 14-stage pairs at 10.23 Mchip/s,
      // one with the Neuman-Hofman 10 secondary code.
      s.band = 0;
      s.signal = 0;
      s.code = '0;
      s.code.source = CodeMemory;
      s.code.memory_base = CodeRamAddrWidth'(E1Word);
      s.code.length = 16'd511;
      s.code.secondary_base = CodeRamAddrWidth'(Cs25Word);
      s.code.secondary_length = 16'(Cs25.len());
      s.code.subcarrier = 16'h00FF;
      s.chip_rate = E1ChipRate;
      s.carrier_hz = L1Hz;
      s.doppler = 1200.0;
      signals.push_back(s);
      s.signal = 1;
      s.code = pair_code(14'h2C01, 14'h3088, 14'h0204, 14'h1234, 0, 700, 1023);
      s.code.g1_init = 14'h2AAA;
      s.chip_rate = PairChipRate;
      s.doppler = -2300.0;
      signals.push_back(s);
      s.band = 1;
      s.signal = 0;
      s.code = pair_code(14'h2015, 14'h2221, 14'h2000, 14'h1A5C, 1900, 0, 2046);
      s.code.secondary_base = CodeRamAddrWidth'(Nh10Word);
      s.code.secondary_length = 16'(Nh10.len());
      s.chip_rate = L5ChipRate;
      s.carrier_hz = L5Hz;
      s.doppler = -1700.0;
      signals.push_back(s);
      s.signal = 1;
      s.code = pair_code(14'h2015, 14'h2221, 14'h0090, 14'h0F0F, 0, 1500, 2046);
      s.doppler = 2600.0;
      signals.push_back(s);

      e1_chips = random_chips(511);
      pair0_chips = pair_chips(signals[1].code);
      l5a_chips = pair_chips(signals[2].code);
      l5b_chips = pair_chips(signals[3].code);
      args = $sformatf({"--seed 41 --ppm 100 ",
                        "--mem cn0=52,dopp=1200,code=100.3,chiprate=1.023e6,carrier=1575.42e6,",
                        "sub=0x00FF,sec=%s,chips=%s ",
                        "--mem cn0=52,dopp=-2300,code=700.7,chiprate=2.046e6,carrier=1575.42e6,",
                        "chips=%s"}, Cs25, e1_chips, pair0_chips);
      check(u_rf0.use_generator(args) == 0, "band 0 generator");
      args = $sformatf({"--seed 42 --ppm -100 ",
                        "--mem cn0=54,dopp=-1700,code=1500.2,chiprate=10.23e6,carrier=1176.45e6,",
                        "sec=%s,chips=%s ",
                        "--mem cn0=54,dopp=2600,code=333.3,chiprate=10.23e6,carrier=1176.45e6,",
                        "chips=%s"}, Nh10, l5a_chips, l5b_chips);
      check(u_rf1.use_generator(args) == 0, "band 1 generator");

      for (int b = 0; b < Bands; b++) begin
        fe_cfg[b] = '0;
        fe_cfg[b].dc_enable = 1'b1;
        fe_cfg[b].dc_shift = 5'd12;
        fe_cfg[b].gain = 8'd32;
      end
      model_init();

      // channel, signal, mode, periods, code and carrier offsets, PLL, FLL, DLL
      plans = '{
          '{2, 0, ModeScalar, 1, 0.03, 0.0, 2, 15.0, 0.0, 1'b0, 2, 2.0},
          '{17, 0, ModeHybrid, 1, 0.0, 60.0, 3, 15.0, 100.0, 1'b0, 2, 2.0},
          '{30, 1, ModeScalar, 1, -0.05, 0.0, 2, 20.0, 0.0, 1'b0, 2, 2.0},
          '{38, 2, ModeScalar, 2, 0.05, 0.0, 3, 15.0, 100.0, 1'b0, 2, 1.0},
          '{45, 2, ModeHybrid, 1, 0.0, 0.0, 2, 15.0, 0.0, 1'b0, 1, 1.0},
          '{PullChannel, 3, ModeHybrid, 1, 0.0, PullOffset, 2, 10.0, 200.0, 1'b1, 2, 2.0},
          '{70, 3, ModeScalar, 1, -0.05, 0.0, 2, 15.0, 0.0, 1'b0, 2, 2.0}
      };

      core_up();
      for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
      ring_setup(0, 16);
      load_chips(E1Word, e1_chips);
      load_chips(Cs25Word, Cs25);
      load_chips(Nh10Word, Nh10);
      same_chips(signals[0].code, e1_chips, Cs25);
      same_chips(signals[1].code, pair0_chips, "");
      same_chips(signals[2].code, l5a_chips, Nh10);
      same_chips(signals[3].code, l5b_chips, "");
      foreach (plans[i]) start_plan(plans[i]);

      bands_up();
      $display("[cycle %0d] bands running", cycle);
      while (u_rf0.index < RunSamples) begin
        repeat (PollCycles) @(posedge clk);
        collect();
      end
      collect();

      // every integration that closed four blocks before the end is in host memory
      for (int b = 0; b < Bands; b++) begin
        published(b, pub[b]);
        check_band_clean(b);
      end
      rd(RegRingDropped, data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      rd(ChanBlock + RegLoopStale, data);
      check(data == 0, $sformatf("%0d stale loop dumps", data));
      foreach (chans[k]) begin
        if (chans[k].complete > (pub[chans[k].band] - 4) * 512)
          chans[k].complete = (pub[chans[k].band] - 4) * 512;
        finish_track(k);
        check(chans[k].matched >= MinDumps, $sformatf(
              "channel %0d: only %0d dumps", chans[k].channel, chans[k].matched));
        $display("channel %0d (band %0d, %s): %0d dumps bit-exact", chans[k].channel,
                 chans[k].band, chans[k].cfg.mode.name(), chans[k].matched);
        if (chans[k].channel == PullChannel) pull_check(k, SampleRate * (1.0 + u_rf1.ppm * 1.0e-6));
      end
      check(pulls_checked == 1, "no FLL pull-in checked");
      $display("%0d records", records_read[0]);
    endtask

    initial begin
      wait (scenario == ScenarioCodes);
      run_codes();
      finish_scenario();
    end
  end
