  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [31:0] ChanBlock = 32'h0001_0000;
  localparam logic [31:0] TrackBlock = 32'h0003_0000;
  localparam logic [31:0] BandPage = 32'h100;

  localparam logic [31:0] RegTimeCtrl = 32'h100;
  localparam logic [31:0] RegTimeCommit = 32'h104;
  localparam logic [31:0] RegEpochFirstLo = 32'h210;
  localparam logic [31:0] RegEpochFirstHi = 32'h214;
  localparam logic [31:0] RegEpochPeriod = 32'h218;
  localparam logic [31:0] RegEpochBand1Offset = 32'h21C;
  localparam logic [31:0] RegCmdCtrl = 32'h400;
  localparam logic [31:0] RegCmdIndexLo = 32'h404;
  localparam logic [31:0] RegCmdIndexHi = 32'h408;
  localparam logic [31:0] RegCmdPush = 32'h424;
  localparam logic [31:0] RegCmdStatus = 32'h430;
  localparam logic [31:0] RegCmdStatusIndexLo = 32'h434;
  localparam logic [31:0] RegCmdStatusIndexHi = 32'h438;
  localparam logic [31:0] RegCmdStatusPop = 32'h43C;

  localparam logic [31:0] RegFeDc = 32'h00;
  localparam logic [31:0] RegFeBlank = 32'h04;
  localparam logic [31:0] RegFeGain = 32'h14;
  localparam logic [31:0] RegFeCommit = 32'h1C;
  localparam logic [31:0] RegFeDropped = 32'h28;
  localparam logic [31:0] RegFeGaps = 32'h2C;
  localparam logic [31:0] RegFeOverflows = 32'h30;
  localparam logic [31:0] RegBandStatus = 32'h44;
  localparam logic [31:0] RegBandPublishedLo = 32'h48;
  localparam logic [31:0] RegBandPublishedHi = 32'h4C;
  localparam logic [31:0] RegRingOverruns = 32'h50;

  localparam logic [31:0] RegChCode = 32'h200;
  localparam logic [31:0] RegChG1Taps = 32'h204;
  localparam logic [31:0] RegChG1Init = 32'h208;
  localparam logic [31:0] RegChG2Taps = 32'h20C;
  localparam logic [31:0] RegChG2Init = 32'h210;
  localparam logic [31:0] RegChCodeBase = 32'h214;
  localparam logic [31:0] RegChSecondary = 32'h218;
  localparam logic [31:0] RegChTap01 = 32'h21C;
  localparam logic [31:0] RegChTap23 = 32'h220;
  localparam logic [31:0] RegChTap45 = 32'h224;
  localparam logic [31:0] RegChMode = 32'h228;
  localparam logic [31:0] RegChFirstDump = 32'h22C;
  localparam logic [31:0] RegChCarrStep = 32'h230;
  localparam logic [31:0] RegChCarrPhase = 32'h234;
  localparam logic [31:0] RegChCodeStepLo = 32'h238;
  localparam logic [31:0] RegChCodeStepHi = 32'h23C;
  localparam logic [31:0] RegChCodeFracLo = 32'h240;
  localparam logic [31:0] RegChCodeFracHi = 32'h244;
  localparam logic [31:0] RegChCodeChip = 32'h248;
  localparam logic [31:0] RegChStartLo = 32'h24C;
  localparam logic [31:0] RegChStartHi = 32'h250;
  localparam logic [31:0] RegChGenG1 = 32'h254;
  localparam logic [31:0] RegChGenG2 = 32'h258;
  localparam logic [31:0] RegChGenChip = 32'h25C;
  localparam logic [31:0] RegChCommit = 32'h260;
  localparam logic [31:0] RegChCommitStatus = 32'h264;
  localparam logic [31:0] RegLoopFlags = 32'h280;
  localparam logic [31:0] RegLoopGain = 32'h284;
  localparam logic [31:0] RegLoopWrite = 32'h2A4;
  localparam logic [31:0] RegLoopStatus = 32'h2A8;
  localparam logic [31:0] RegChanIntStatus = 32'h2C0;

  localparam logic [31:0] RegTrackEpochCompleted = 32'h090;
  localparam logic [31:0] RegTrackEpochDropped = 32'h094;
  localparam logic [31:0] RegTrackEpochBands = 32'h098;

  function automatic logic [31:0] ring_reg(int r, logic [31:0] offset);
    return 32'h300 + 32'h20 * r + offset;
  endfunction

  function automatic logic [31:0] band_reg(int b, logic [31:0] offset);
    return ChanBlock + BandPage * b + offset;
  endfunction

  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;

  // ==========================================================================
  // HOST SEQUENCES
  // ==========================================================================
  task automatic wr(logic [31:0] addr, logic [31:0] data, axi_resp_e resp = RespOkay);
    u_host.write(addr, data, resp);
  endtask

  task automatic rd(logic [31:0] addr, output logic [31:0] data, input axi_resp_e resp = RespOkay);
    u_host.read(addr, data, resp);
  endtask

  task automatic fe_setup(int b, fe_cfg_t c);
    wr(band_reg(b, RegFeDc), {19'b0, c.dc_shift, 7'b0, c.dc_enable});
    wr(band_reg(b, RegFeBlank), {31'b0, c.blank_enable});
    wr(band_reg(b, RegFeGain), {24'b0, c.gain});
    wr(band_reg(b, RegFeCommit), 32'h1);
  endtask

  task automatic stage_channel(chan_cfg_t c);
    wr(ChanBlock + RegChCode, {c.code.length, 15'b0, c.code.source});
    wr(ChanBlock + RegChG1Taps, {2'b0, c.code.g1_output, 2'b0, c.code.g1_feedback});
    wr(ChanBlock + RegChG1Init, {c.code.g1_restart, 2'b0, c.code.g1_init});
    wr(ChanBlock + RegChG2Taps, {2'b0, c.code.g2_output, 2'b0, c.code.g2_feedback});
    wr(ChanBlock + RegChG2Init, {c.code.g2_restart, 2'b0, c.code.g2_init});
    wr(ChanBlock + RegChCodeBase, {4'b0, c.code.secondary_base, 4'b0, c.code.memory_base});
    wr(ChanBlock + RegChSecondary, {c.code.subcarrier, c.code.secondary_length});
    wr(ChanBlock + RegChTap01, {16'(c.tap_offset[1]), 16'(c.tap_offset[0])});
    wr(ChanBlock + RegChTap23, {16'(c.tap_offset[3]), 16'(c.tap_offset[2])});
    wr(ChanBlock + RegChTap45, {16'(c.tap_offset[5]), 16'(c.tap_offset[4])});
    wr(ChanBlock + RegChMode, {16'b0, c.int_periods, 6'b0, c.mode});
    wr(ChanBlock + RegChFirstDump, c.first_dump_epoch);
    wr(ChanBlock + RegChCarrStep, c.carr_step);
    wr(ChanBlock + RegChCarrPhase, c.carr_phase);
    wr(ChanBlock + RegChCodeStepLo, c.code_step[31:0]);
    wr(ChanBlock + RegChCodeStepHi, {16'b0, c.code_step[47:32]});
    wr(ChanBlock + RegChCodeFracLo, c.code_frac[31:0]);
    wr(ChanBlock + RegChCodeFracHi, {16'b0, c.code_frac[47:32]});
    wr(ChanBlock + RegChCodeChip, {c.secondary_index, c.code_chip});
    wr(ChanBlock + RegChStartLo, c.start_block[31:0]);
    wr(ChanBlock + RegChStartHi, 32'(c.start_block[BlockNumWidth-1:32]));
    wr(ChanBlock + RegChGenG1, {c.code_state.g1_count, 2'b0, c.code_state.g1_state});
    wr(ChanBlock + RegChGenG2, {c.code_state.g2_count, 2'b0, c.code_state.g2_state});
    wr(ChanBlock + RegChGenChip, {c.code_state.secondary_index, c.code_state.chip});
  endtask

  task automatic commit_channel(int channel, commit_action_e action, int generation);
    logic [31:0] data;
    int unsigned polls = 0;
    wr(ChanBlock + RegChCommit, {22'b0, action, 1'b0, 7'(channel)});
    do begin
      rd(ChanBlock + RegChCommitStatus, data);
      check(++polls < 1000, $sformatf("commit of channel %0d never finished", channel));
    end while (data[0]);
    check(data[14:8] == 7'(channel) && data[23:16] == 8'(generation), $sformatf(
          "commit of channel %0d: status %h, expected generation %0d", channel, data, generation));
  endtask

  task automatic write_coef(int channel, loop_coef_t coef);
    logic [31:0] data;
    loop_gain_t gains[8] = '{
        coef.pll_prop,
        coef.pll_vel,
        coef.pll_acc,
        coef.fll_vel,
        coef.fll_acc,
        coef.dll_prop,
        coef.dll_vel,
        coef.code_aid
    };
    wr(ChanBlock + RegLoopFlags, {31'b0, coef.fll_four_quadrant});
    foreach (gains[k]) wr(ChanBlock + RegLoopGain + 4 * k, {10'b0, gains[k].shift, gains[k].mant});
    wr(ChanBlock + RegLoopWrite, 32'(channel));
    do rd(ChanBlock + RegLoopStatus, data); while (data[0]);
  endtask

  task automatic ring_setup(int r, logic [63:0] base, int log2_bytes);
    logic [31:0] data;
    wr(ring_reg(r, 32'h04), base[31:0]);
    wr(ring_reg(r, 32'h08), base[63:32]);
    wr(ring_reg(r, 32'h0C), 32'(log2_bytes));
    wr(ring_reg(r, 32'h00), 32'h1);
    rd(ring_reg(r, 32'h18), data);
    check(data[1:0] == 2'd1, $sformatf("ring %0d status %h after enable", r, data));
  endtask

  task automatic published_block(int b, output longint block);
    logic [31:0] lo;
    logic [31:0] hi;
    rd(band_reg(b, RegBandPublishedLo), lo);
    rd(band_reg(b, RegBandPublishedHi), hi);
    block = longint'({hi, lo});
  endtask

  // ==========================================================================
  // CHANNEL SETTINGS
  // ==========================================================================
  // G2 output mask of a C/A PRN from its two phase selector stages
  function automatic code_cfg_t ca_code(int first_stage, int second_stage);
    code_cfg_t code = CodeCfgGpsCa;
    code.g2_output = LfsrWidth'((1 << (first_stage - 1)) | (1 << (second_stage - 1)));
    return code;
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

  function automatic real frac_of(real x);
    return x - $floor(x);
  endfunction

  `include "dv/common/nen_chan_setup.svh"

  // Start state from the generator's truth at the first sample of the start block. base is the
  // generator sample of band index 0, which moves at a band reset.
  function automatic chan_cfg_t truth_cfg(chandle generator, int signal, longint base, real fs, real doppler,
                                          real carrier, code_cfg_t code, chan_mode_e mode, int periods,
                                          longint start_block);
    chan_cfg_t cfg = '0;
    longint first = start_block * 512;
    real chips = nen_gen_dpi_code_phase(generator, signal, base + first);
    real cycles = nen_gen_dpi_carrier_phase(generator, signal, base + first);
    real length = real'(code.length);
    real position = chips - length * $floor(chips / length);
    cfg.code = code;
    default_taps(cfg);
    cfg.mode = mode;
    cfg.int_periods = IntPeriodsWidth'(periods);
    cfg.first_dump_epoch = 32'd1;
    cfg.carr_step = CarrPhaseWidth'(longint'(doppler / fs * 4294967296.0));
    cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
    cfg.code_step = CodeFracWidth'(longint'(ChipRate * (1.0 + doppler / carrier) / fs * 281474976710656.0));
    cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
    cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
    cfg.start_block = block_num_t'(start_block);
    cfg.code_state = model_code_state_at(cfg.code, int'(cfg.code_chip) - WindowBehind, 0);
    return cfg;
  endfunction

  // ==========================================================================
  // DUMP RECORDS
  // ==========================================================================
  function automatic dump_t decode_dump(record_t r, output bit [15:0] seq);
    dump_t d = '0;
    logic [31:0] words[12];
    d.channel = channel_t'(r[0][15:8]);
    seq = r[0][31:16];
    d.flags.valid = r[0][32];
    d.flags.gap = r[0][33];
    d.flags.overflow = r[0][34];
    d.flags.overrun = r[0][35];
    d.flags.blanked = r[0][36];
    d.mode = chan_mode_e'(r[0][38:37]);
    d.flags.band_gen = r[0][47:40];
    d.dump_count = DumpCountWidth'(r[0][55:48]);
    d.generation = r[0][63:56];
    d.index = r[0][127:64];
    for (int k = 0; k < 12; k++) words[k] = r[1+k/4][32*(k%4)+:32];
    for (int t = 0; t < Taps; t++) begin
      d.acc[t].i = words[2*t];
      d.acc[t].q = words[2*t+1];
    end
    return d;
  endfunction

  function automatic bit same_dump(dump_t got, dump_t want);
    if (got.channel != want.channel || got.generation != want.generation || got.mode != want.mode) return 1'b0;
    if (got.index != want.index || got.dump_count[7:0] != want.dump_count[7:0]) return 1'b0;
    if (got.flags != want.flags) return 1'b0;
    for (int t = 0; t < Taps; t++) if (got.acc[t] != want.acc[t]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string dump_text(dump_t d);
    return $sformatf("ch %0d gen %0d mode %0d index %0d count %0d flags %p P (%0d, %0d) N (%0d, %0d)", d.channel,
                     d.generation, d.mode, d.index, d.dump_count[7:0], d.flags, d.acc[TapPrompt].i,
                     d.acc[TapPrompt].q, d.acc[TapNoise].i, d.acc[TapNoise].q);
  endfunction
