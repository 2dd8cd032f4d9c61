  function automatic code_cfg_t ca_code(int unsigned g2_output);
    code_cfg_t code = CodeCfgGpsCa;
    code.g2_output = LfsrWidth'(g2_output);
    return code;
  endfunction

  // G2 output taps of C/A PRNs 1 to 32 (two-tap selection of the interface specification)
  function automatic int unsigned ca_taps(int prn);
    int unsigned pairs[32][2] = '{
        '{2, 6}, '{3, 7}, '{4, 8}, '{5, 9}, '{1, 9}, '{2, 10}, '{1, 8}, '{2, 9},
        '{3, 10}, '{2, 3}, '{3, 4}, '{5, 6}, '{6, 7}, '{7, 8}, '{8, 9}, '{9, 10},
        '{1, 4}, '{2, 5}, '{3, 6}, '{4, 7}, '{5, 8}, '{6, 9}, '{1, 3}, '{4, 6},
        '{5, 7}, '{6, 8}, '{7, 9}, '{8, 10}, '{1, 6}, '{2, 7}, '{3, 8}, '{4, 9}
    };
    return (1 << (pairs[prn-1][0] - 1)) | (1 << (pairs[prn-1][1] - 1));
  endfunction

  // A 127-chip pair of 7-stage registers, x^7 + x^3 + 1 and x^7 + x^3 + x^2 + x + 1.
  function automatic code_cfg_t short_code();
    code_cfg_t code = '0;
    code.source = CodeLfsr;
    code.g1_feedback = 14'h0044;
    code.g1_output = 14'h0040;
    code.g1_init = 14'h007F;
    code.g2_feedback = 14'h0047;
    code.g2_output = 14'h0040;
    code.g2_init = 14'h005A;
    code.length = 16'd127;
    return code;
  endfunction

  function automatic string short_chips();
    string chips = "";
    for (int j = 0; j < 127; j++)
    chips = {chips, (model_code_chip(short_code(), 1'b0, j) != 0) ? "1" : "0"};
    return chips;
  endfunction

  function automatic real frac_of(real x);
    return x - $floor(x);
  endfunction

  `include "dv/common/nen_chan_setup.svh"

  // Start state from the generator's truth at the first sample of the start block. The carrier
  // and code rates follow the band's sample clock, so a channel on the signal stays on it. A band
  // reset restarts the sample index but not the generator, so generator_base is the generator
  // sample of index 0.
  function automatic chan_cfg_t truth_cfg(chandle generator, int signal, real ppm, real carrier_hz,
                                          real doppler, code_cfg_t code, chan_mode_e mode,
                                          int periods, longint start_block,
                                          longint generator_base = 0);
    chan_cfg_t cfg = '0;
    longint first = generator_base + start_block * 512;
    real fs = SampleRate * (1.0 + ppm * 1.0e-6);
    real chips = nen_gen_dpi_code_phase(generator, signal, first);
    real cycles = nen_gen_dpi_carrier_phase(generator, signal, first);
    real length = real'(code.length);
    real position = chips - length * $floor(chips / length);
    cfg.code = code;
    default_taps(cfg);
    cfg.mode = mode;
    cfg.int_periods = IntPeriodsWidth'(periods);
    cfg.first_dump_epoch = 32'd1;
    cfg.carr_step = CarrPhaseWidth'(longint'(doppler / fs * 4294967296.0));
    cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
    cfg.code_step = CodeFracWidth
        '(longint'(ChipRate * (1.0 + doppler / carrier_hz) / fs * 281474976710656.0));
    cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
    cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
    cfg.secondary_index = '0;
    cfg.start_block = block_num_t'(start_block);
    cfg.code_state = model_start_state(cfg);
    return cfg;
  endfunction
