
  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int unsigned Bands = 2;
  localparam int unsigned Channels = 72;
  localparam int unsigned IrqLines = 8;  // wider than the port, so more lines connect unchanged
  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;
  localparam real CorePeriodPs = 2604.1667;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [31:0] RegId = 32'h000;
  localparam logic [31:0] RegIntStatus = 32'h010;
  localparam logic [31:0] RegIntEnable = 32'h014;
  localparam logic [31:0] RegIntPending = 32'h018;
  localparam logic [31:0] RegTimeCtrl = 32'h100;
  localparam logic [31:0] RegTimeCommit = 32'h104;
  localparam logic [31:0] RegTimeRate = 32'h108;
  localparam logic [31:0] RegTimeStepFrac = 32'h10C;
  localparam logic [31:0] RegTimeStepLo = 32'h110;
  localparam logic [31:0] RegTimeStepHi = 32'h114;
  localparam logic [31:0] RegTimeCapture = 32'h118;
  localparam logic [31:0] RegTimeNowFrac = 32'h11C;
  localparam logic [31:0] RegTimeNowLo = 32'h120;
  localparam logic [31:0] RegTimeNowHi = 32'h124;
  localparam logic [31:0] RegPpsInstantFrac = 32'h140;
  localparam logic [31:0] RegPpsInstantLo = 32'h144;
  localparam logic [31:0] RegPpsInstantHi = 32'h148;
  localparam logic [31:0] RegPpsOffsetLo = 32'h14C;
  localparam logic [31:0] RegPpsOffsetHi = 32'h150;
  localparam logic [31:0] RegPpsPeriodLo = 32'h154;
  localparam logic [31:0] RegPpsPeriodHi = 32'h158;
  localparam logic [31:0] RegPpsPulse = 32'h15C;
  localparam logic [31:0] RegPpsError = 32'h160;
  localparam logic [31:0] RegPpsStatus = 32'h164;
  localparam logic [31:0] RegPpsCount = 32'h168;
  localparam logic [31:0] RegPpsTimeFrac = 32'h16C;
  localparam logic [31:0] RegPpsTimeLo = 32'h170;
  localparam logic [31:0] RegPpsTimeHi = 32'h174;
  localparam logic [31:0] RegPpsNextFrac = 32'h178;
  localparam logic [31:0] RegPpsNextLo = 32'h17C;
  localparam logic [31:0] RegPpsNextHi = 32'h180;
  localparam logic [31:0] RegEventCtrl = 32'h200;
  localparam logic [31:0] RegEventDropped = 32'h204;
  localparam logic [31:0] RegRingCtrl = 32'h300;  // ring r at + 0x20 r
  localparam logic [31:0] RegRingBaseLo = 32'h304;
  localparam logic [31:0] RegRingBaseHi = 32'h308;
  localparam logic [31:0] RegRingSize = 32'h30C;
  localparam logic [31:0] RegRingRdPtr = 32'h310;
  localparam logic [31:0] RegRingWrPtr = 32'h314;
  localparam logic [31:0] RegRingStatus = 32'h318;
  localparam logic [31:0] RegRingDropped = 32'h31C;
  localparam logic [31:0] RegCmdCtrl = 32'h400;
  localparam logic [31:0] RegCmdIndexLo = 32'h404;
  localparam logic [31:0] RegCmdIndexHi = 32'h408;
  localparam logic [31:0] RegCmdCarrStep = 32'h40C;
  localparam logic [31:0] RegCmdCodeStepLo = 32'h410;
  localparam logic [31:0] RegCmdCodeStepHi = 32'h414;
  localparam logic [31:0] RegCmdCarrAdjust = 32'h418;
  localparam logic [31:0] RegCmdCodeAdjustLo = 32'h41C;
  localparam logic [31:0] RegCmdCodeAdjustHi = 32'h420;
  localparam logic [31:0] RegCmdPush = 32'h424;
  localparam logic [31:0] RegCmdLevel = 32'h428;
  localparam logic [31:0] RegCmdStatus = 32'h430;
  localparam logic [31:0] RegCmdStatusIndexLo = 32'h434;
  localparam logic [31:0] RegCmdStatusIndexHi = 32'h438;
  localparam logic [31:0] RegCmdStatusPop = 32'h43C;

  localparam int unsigned IntPps = 0;
  localparam int unsigned IntEvent = 1;
  localparam int unsigned IntRingWritten = 4;
  localparam int unsigned IntRingDrop = 8;
  localparam int unsigned IntRingHalt = 12;
  localparam int unsigned IntCmdStatus = 16;
  localparam int unsigned IntCmdReject = 17;

  localparam logic [31:0] ChanBlock = 32'h0001_0000;
  localparam logic [31:0] BandPage = 32'h100;
  localparam logic [31:0] RegFeDc = 32'h00;
  localparam logic [31:0] RegFeBlank = 32'h04;
  localparam logic [31:0] RegFeBlankLevel = 32'h08;
  localparam logic [31:0] RegFeNotch0 = 32'h0C;
  localparam logic [31:0] RegFeNotch1 = 32'h10;
  localparam logic [31:0] RegFeGain = 32'h14;
  localparam logic [31:0] RegFeAgcWindow = 32'h18;
  localparam logic [31:0] RegFeCommit = 32'h1C;
  localparam logic [31:0] RegFeCfgIndexLo = 32'h20;
  localparam logic [31:0] RegFeCfgIndexHi = 32'h24;
  localparam logic [31:0] RegFeDropped = 32'h28;
  localparam logic [31:0] RegFeGaps = 32'h2C;
  localparam logic [31:0] RegFeOverflows = 32'h30;
  localparam logic [31:0] RegFeRestarts = 32'h38;
  localparam logic [31:0] RegBandStatus = 32'h44;
  localparam logic [31:0] RegBandPublishedLo = 32'h48;
  localparam logic [31:0] RegBandPublishedHi = 32'h4C;
  localparam logic [31:0] RegRingOverruns = 32'h50;
  localparam logic [31:0] RegRingFlushes = 32'h54;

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
  localparam logic [31:0] RegLoopStale = 32'h2AC;
  localparam logic [31:0] RegChanIntStatus = 32'h2C0;
  localparam logic [31:0] RegChanIntEnable = 32'h2C4;
  localparam int unsigned IntTimeLost = 0;  // + band
  localparam int unsigned IntOverrun = 2;  // + band

  // host memory
  localparam logic [63:0] RingBase[4] = '{
      64'h0000_0040_0010_0000,
      64'h0000_0040_0800_0000,
      64'h0000_0040_0C00_0000,
      64'h0000_0040_0E00_0000
  };

  // ==========================================================================
  // CLOCKS, RESET AND DUT
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;  // core cycles since time zero
  longint run_cycle;  // cycles since the last core reset ended, cycle 0 the first with rst_n high

  always #(1302.083ps) clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_cycle <= rst_n ? run_cycle + 1 : -1;
  end

  logic [Bands-1:0] sample_clk;
  logic [Bands-1:0] sample_rst_n;
  logic [Bands-1:0] rf_valid;
  sample_t rf_sample[Bands];
  logic [Bands-1:0][SampleRailWidth-1:0] rf_i;
  logic [Bands-1:0][SampleRailWidth-1:0] rf_q;

  nen_rf_driver #(
      .SEED(3)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (sample_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .SEED(4)
  ) u_rf1 (
      .clk_o   (sample_clk[1]),
      .rst_no  (sample_rst_n[1]),
      .valid_o (rf_valid[1]),
      .sample_o(rf_sample[1])
  );

  for (genvar b = 0; b < Bands; b++) begin : g_rf
    assign rf_i[b] = rf_sample[b].i;
    assign rf_q[b] = rf_sample[b].q;
  end

  axil_req_t                     axil_req;
  axil_rsp_t                     axil_rsp;
  axi_req_t                      axi_req;
  axi_rsp_t                      axi_rsp;
  logic      [              3:0] event_pins = '0;
  logic                          pps;
  logic      [PpsErrorWidth-1:0] pps_error;
  logic      [     IrqLines-1:0] irq;

  nen_axil_host #(
      .SEED(7)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  nen_axi_mem #(
      .SEED(8)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off WIDTHEXPAND */
  nen_top #(
      .CFG(CFG)
  ) u_dut (
      .sample_clk_i (sample_clk),
      .sample_rst_ni(sample_rst_n),
      .rf_valid_i   (rf_valid),
      .rf_i_i       (rf_i),
      .rf_q_i       (rf_q),
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .event_i      (event_pins),
      .pps_o        (pps),
      .pps_error_o  (pps_error),
      .irq_o        (irq)
  );
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  int unsigned checks;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction

  longint watchdog_cycles = 4_000_000;  // each scenario sets its own

  initial begin
    while (cycle < watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

  // No port accepts a transfer while the core is in reset.
  always @(negedge clk) begin
    if (!rst_n) begin
      check(!axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready && !axil_rsp.b_valid &&
            !axil_rsp.r_valid, "AXI4-Lite ready or valid high in reset");
      check(!axi_req.aw_valid && !axi_req.w_valid && !axi_req.b_ready,
            "AXI4 valid or ready high in reset");
    end
  end

  task automatic wr(logic [31:0] addr, logic [31:0] data, axi_resp_e resp = RespOkay);
    u_host.write(addr, data, resp);
  endtask

  task automatic rd(logic [31:0] addr, output logic [31:0] data, input axi_resp_e resp = RespOkay);
    u_host.read(addr, data, resp);
  endtask

  task automatic rd64(logic [31:0] addr, output longint value);
    logic [31:0] lo, hi;
    rd(addr, lo);
    rd(addr + 4, hi);
    value = {hi, lo};
  endtask

  function automatic logic [31:0] band_reg(int b, logic [31:0] offset);
    return ChanBlock + BandPage * b + offset;
  endfunction

  function automatic logic [31:0] ring_reg(int r, logic [31:0] offset);
    return offset + 32'h20 * r;
  endfunction

  task automatic published(int b, output longint block);
    logic [31:0] lo, hi;
    rd(band_reg(b, RegBandPublishedLo), lo);
    rd(band_reg(b, RegBandPublishedHi), hi);
    block = {hi, lo};
  endtask

  task automatic wait_band_index(int b, longint index);
    if (b == 0) while (u_rf0.index < index) @(posedge clk);
    else while (u_rf1.index < index) @(posedge clk);
  endtask

  // ==========================================================================
  // CHANNELS
  // ==========================================================================
  typedef struct {
    int          channel;
    int          band;
    chan_cfg_t   cfg;
    loop_coef_t  coef;
    int          generation;
    chandle      model;
    longint      model_end;   // model has run to this sample
    longint      complete;    // model dumps before this index must be in host memory
    longint      stop_index;  // model not run past this index
    dump_t       hw[$];
    dump_t       want[$];
    int unsigned matched;
    bit          resync;      // model dumps may be absent until the next one in host memory
    int unsigned skipped;     // model dumps absent from host memory
    longint      dump_index[$];  // index of every dump matched
  } chan_t;

  chan_t chans[$];
  int track_of[int];  // channel * 256 + generation to its entry in chans
  chandle fe_model[Bands];
  chandle ring_model[Bands];
  chandle loop_model;
  fe_cfg_t fe_cfg[Bands];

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
    cfg.code_state = model_code_state_at(cfg.code, int'(cfg.code_chip) - WindowBehind, 0);
    return cfg;
  endfunction

  // ==========================================================================
  // HOST SEQUENCES
  // ==========================================================================
  task automatic fe_setup(int b, fe_cfg_t c);
    wr(band_reg(b, RegFeDc), {19'b0, 3'b0, c.dc_shift, 7'b0, c.dc_enable});
    wr(band_reg(b, RegFeBlank), {31'b0, c.blank_enable});
    wr(band_reg(b, RegFeBlankLevel), {c.blank_hold, c.blank_threshold});
    wr(band_reg(b, RegFeNotch0), {
       19'b0, c.notch[0].step_shift, 1'b0, c.notch[0].pole_shift, 3'b0, c.notch[0].enable});
    wr(band_reg(b, RegFeNotch1), {
       19'b0, c.notch[1].step_shift, 1'b0, c.notch[1].pole_shift, 3'b0, c.notch[1].enable});
    wr(band_reg(b, RegFeGain), {24'b0, c.gain});
    wr(band_reg(b, RegFeAgcWindow), {8'b0, c.agc_window});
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

  // returns the generation the channel carries from this commit on
  task automatic commit_channel(int channel, commit_action_e action, output int generation);
    logic [31:0] data;
    int unsigned polls = 0;
    wr(ChanBlock + RegChCommit, {22'b0, action, 1'b0, 7'(channel)});
    do begin
      rd(ChanBlock + RegChCommitStatus, data);
      check(++polls < 2000, $sformatf("commit of channel %0d never finished", channel));
    end while (data[0]);
    check(data[14:8] == 7'(channel), $sformatf("commit status %h names another channel", data));
    generation = int'(data[23:16]);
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

  // Start a track in hardware and in the model. Returns its entry in chans.
  task automatic start_track(int channel, chan_cfg_t cfg, output int k);
    chan_t c;
    int generation;
    c.channel = channel;
    c.band = channel / 36;
    c.cfg = cfg;
    c.model_end = longint'(cfg.start_block) * 512;
    c.complete = 64'h7fff_ffff_ffff_ffff;
    c.stop_index = 64'h7fff_ffff_ffff_ffff;
    c.matched = 0;
    c.resync = 1'b0;
    c.skipped = 0;
    c.coef = make_coef((c.band == 0) ? 1575.42e6 : 1176.45e6, 1.0e-3);
    write_coef(channel, c.coef);
    stage_channel(cfg);
    commit_channel(channel, CommitStart, generation);
    c.generation = generation;
    c.model = nen_model_chan_new(channel);
    check(model_chan_start(c.model, cfg) == 0, "model start");
    nen_model_chan_set_generation(c.model, generation);
    model_loop_coef(loop_model, channel, c.coef);
    nen_model_loop_commit(loop_model, channel, generation);
    k = chans.size();
    track_of[channel*256+generation] = k;
    chans.push_back(c);
  endtask

  // Stop a track. Where it stops depends on timing, so the model runs three blocks past the
  // published block, and only dumps closing two blocks before it must be in host memory.
  task automatic stop_track(int k);
    int generation;
    longint block;
    published(chans[k].band, block);
    commit_channel(chans[k].channel, CommitStop, generation);
    chans[k].complete = (block - 2) * 512;
    chans[k].stop_index = (block + 3) * 512;
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  block_flags_t model_block_flags[Bands];
  longint fed[Bands];  // next index to give the front-end model
  int band_gen[Bands];

  function automatic byte unsigned rf_byte(int b, longint k);
    return (b == 0) ? u_rf0.sample_at(k) : u_rf1.sample_at(k);
  endfunction

  function automatic void model_init();
    for (int b = 0; b < Bands; b++) begin
      fe_model[b]   = nen_model_fe_new();
      ring_model[b] = nen_model_ring_new();
      model_fe_commit(fe_model[b], fe_cfg[b]);
      model_block_flags[b] = '0;
    end
    loop_model = nen_model_loop_new();
  endfunction

  // The front-end model takes the same entries as the hardware, from the first one it popped.
  function automatic void feed(int b, longint upto);
    longint index;
    byte unsigned sample;
    int flags;
    while (fed[b] < upto) begin
      byte unsigned s = rf_byte(b, fed[b]);
      void'(nen_model_fe_entry(
          fe_model[b], fed[b], 1, int'(signed'(s[3:0])), int'(signed'(s[7:4]))
      ));
      while (nen_model_fe_pop(
          fe_model[b], index, sample, flags
      ) != 0) begin
        nen_model_ring_write(ring_model[b], index, sample);
        model_block_flags[b].gap |= flags[0];
        model_block_flags[b].overflow |= flags[1];
        model_block_flags[b].blanked |= flags[2];
        if (index % 512 == 511) begin
          nen_model_ring_flags(ring_model[b], index / 512, int'(model_block_flags[b].gap),
                               int'(model_block_flags[b].overflow), 0,
                               int'(model_block_flags[b].blanked), band_gen[b]);
          model_block_flags[b] = '0;
        end
      end
      fed[b]++;
    end
  endfunction

  // Run one track's model to upto, closing its scalar and hybrid loops with the loop model.
  function automatic void model_run(int k, longint upto);
    dump_t d;
    loop_update_t u;
    int r;
    if (upto > chans[k].stop_index) upto = chans[k].stop_index;
    if (upto <= chans[k].model_end) return;
    forever begin
      r = nen_model_chan_run(chans[k].model, ring_model[chans[k].band], upto);
      check(r >= 0, $sformatf("channel %0d: model run failed", chans[k].channel));
      while (model_dump_pop(
          chans[k].model, d
      )) begin
        chans[k].want.push_back(d);
        if (d.mode != ModeVector) begin
          check(model_loop_dump(loop_model, d, u) == 1, $sformatf(
                "channel %0d: no model update", d.channel));
          void'(nen_model_chan_update(
              chans[k].model,
              int'(u.generation),
              int'(u.carr_correction),
              longint'(signed'(u.code_correction))
          ));
        end
      end
      if (r != RunWait) break;
    end
    chans[k].model_end = upto;
  endfunction

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  int unsigned ring_log2[4] = '{16, 16, 16, 16};
  longint ring_rd[4];  // host read offset
  int unsigned ring_seq[4];  // next expected sequence number
  int unsigned records_read[4];
  record_t event_records[$];

  function automatic dump_t decode_dump(record_t r);
    dump_t d = '0;
    logic [31:0] words[12];
    d.channel = channel_t'(r[0][15:8]);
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

  task automatic ring_setup(int r, int unsigned log2);
    logic [31:0] data;
    ring_log2[r] = log2;
    wr(ring_reg(r, RegRingBaseLo), RingBase[r][31:0]);
    wr(ring_reg(r, RegRingBaseHi), RingBase[r][63:32]);
    wr(ring_reg(r, RegRingSize), log2);
    wr(ring_reg(r, RegRingRdPtr), 32'h0);
    wr(ring_reg(r, RegRingCtrl), 32'h1);
    rd(ring_reg(r, RegRingStatus), data);
    check(data[1:0] == 2'd1, $sformatf("ring %0d status %h after enable", r, data));
    ring_rd[r] = 0;
    ring_seq[r] = 0;
  endtask

  function automatic void take_dump(record_t rec, longint offset);
    dump_t d = decode_dump(rec);
    int key = int'(d.channel) * 256 + int'(d.generation);
    check(rec[0][39] == (d.channel >= 36), $sformatf("dump at %0d has band %0d", offset, rec[0][39]));
    check(track_of.exists(key), $sformatf(
          "dump of channel %0d generation %0d, which was never started", d.channel, d.generation));
    chans[track_of[key]].hw.push_back(d);
  endfunction

  // Read every published record of ring r and hand the read pointer back. Sequence numbers must
  // follow on, unless gaps are allowed (after a drop).
  task automatic read_ring(int r, bit allow_gaps = 1'b0);
    logic [31:0] wr_ptr;
    longint size = longint'(1) << ring_log2[r];
    rd(ring_reg(r, RegRingWrPtr), wr_ptr);
    check(wr_ptr % 64 == 0 && longint'(wr_ptr) < size, $sformatf(
          "ring %0d write pointer %h", r, wr_ptr));
    while (ring_rd[r] != longint'(wr_ptr)) begin
      record_t rec;
      logic [15:0] seq;
      for (int beat = 0; beat < RecordBeats; beat++)
      rec[beat] = u_mem.read_beat(RingBase[r] + ring_rd[r] + 16 * beat);
      seq = rec[0][31:16];
      if (allow_gaps) check(16'(seq - 16'(ring_seq[r])) < 16'h8000, $sformatf(
            "ring %0d record at %0d has sequence %0d, expected %0d or later", r, ring_rd[r], seq,
            ring_seq[r]));
      else
        check(seq == 16'(ring_seq[r]), $sformatf(
              "ring %0d record at %0d has sequence %0d, expected %0d", r, ring_rd[r], seq,
              ring_seq[r]));
      ring_seq[r] = int'(seq) + 1;
      if (rec[0][7:0] == 8'h01) begin
        check(r == 0, $sformatf("dump record in ring %0d", r));
        take_dump(rec, ring_rd[r]);
      end else if (rec[0][7:0] == 8'h04) begin
        check(r == 1, $sformatf("event record in ring %0d", r));
        event_records.push_back(rec);
      end else begin
        check(1'b0, $sformatf("ring %0d record at %0d has type %h", r, ring_rd[r], rec[0][7:0]));
      end
      records_read[r]++;
      ring_rd[r] = (ring_rd[r] + 64) % size;
    end
    wr(ring_reg(r, RegRingRdPtr), 32'(ring_rd[r]));
  endtask

  function automatic longint power(acc_pair_t a);
    return longint'(a.i) * longint'(a.i) + longint'(a.q) * longint'(a.q);
  endfunction

  function automatic void compare_dump(int k, dump_t got, dump_t want);
    string where = $sformatf("channel %0d gen %0d dump at %0d", chans[k].channel,
                             chans[k].generation, want.index);
    check(got.channel == want.channel && got.generation == want.generation &&
          got.mode == want.mode, $sformatf(
          "%s: gen %0d mode %0d, model gen %0d mode %0d",
          where, got.generation, got.mode, want.generation, want.mode));
    check(got.index == want.index && got.dump_count[7:0] == want.dump_count[7:0], $sformatf(
          "%s: index %0d count %0d, model index %0d count %0d", where, got.index,
          got.dump_count[7:0], want.index, want.dump_count[7:0]));
    check(got.flags == want.flags, $sformatf("%s: flags %p, model %p", where, got.flags,
                                             want.flags));
    for (int t = 0; t < Taps; t++) begin
      check(got.acc[t] == want.acc[t], $sformatf(
            "%s tap %0d: (%0d, %0d), model (%0d, %0d)", where, t, got.acc[t].i, got.acc[t].q,
            want.acc[t].i, want.acc[t].q));
    end
  endfunction

  // Compare host memory with the model in dump order. While a track resyncs after lost records,
  // model dumps older than the next one in host memory are skipped.
  function automatic void compare_track(int k);
    while (chans[k].hw.size() > 0 && chans[k].want.size() > 0) begin
      dump_t got = chans[k].hw[0];
      dump_t want = chans[k].want[0];
      if (chans[k].resync && got.index > want.index) begin
        chans[k].skipped++;
        void'(chans[k].want.pop_front());
        continue;
      end
      chans[k].resync = 1'b0;
      compare_dump(k, got, want);
      chans[k].dump_index.push_back(longint'(got.index));
      void'(chans[k].hw.pop_front());
      void'(chans[k].want.pop_front());
      chans[k].matched++;
    end
  endfunction

  // At the end: nothing left over in host memory, and every model dump that closed before the
  // track's complete index has been seen.
  function automatic void finish_track(int k);
    compare_track(k);
    check(chans[k].hw.size() == 0, $sformatf(
          "channel %0d gen %0d: %0d dumps in host memory beyond the model (first at %0d)",
          chans[k].channel, chans[k].generation, chans[k].hw.size(),
          chans[k].hw.size() ? chans[k].hw[0].index : 0));
    foreach (chans[k].want[j]) begin
      check(longint'(chans[k].want[j].index) >= chans[k].complete, $sformatf(
            "channel %0d gen %0d: model dump at %0d missing from host memory", chans[k].channel,
            chans[k].generation, chans[k].want[j].index));
    end
  endfunction

  // ==========================================================================
  // BRING-UP
  // ==========================================================================
  longint first_index[Bands];

  // Core out of reset with both bands still held, so the first entry of each band is index 0.
  // The reset ends in the time step of a rising edge, as in top_smoke.
  task automatic core_up();
    #1ps rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);
  endtask

  // Release both bands and learn the first index each front end popped.
  task automatic bands_up();
    logic [31:0] data;
    fork
      u_rf0.release_reset();
      u_rf1.release_reset();
    join
    repeat (2000) @(posedge clk);
    for (int b = 0; b < Bands; b++) begin
      rd(band_reg(b, RegFeDropped), data);
      first_index[b] = longint'(data);
      fed[b] = first_index[b];
      rd(band_reg(b, RegFeCfgIndexLo), data);
      check(longint'(data) == first_index[b], $sformatf(
            "band %0d: settings taken at %0d, first entry %0d", b, data, first_index[b]));
    end
  endtask

  // Front end and ring counters after a clean run of band b.
  task automatic check_band_clean(int b);
    logic [31:0] data;
    rd(band_reg(b, RegFeDropped), data);
    check(longint'(data) == first_index[b], $sformatf(
          "band %0d dropped %0d entries after its start", b, longint'(data) - first_index[b]));
    rd(band_reg(b, RegFeGaps), data);
    check(data == 0, $sformatf("band %0d: %0d gaps", b, data));
    rd(band_reg(b, RegFeOverflows), data);
    check(longint'(data) == first_index[b] % 512, $sformatf(
          "band %0d: %0d overflow samples, first index %0d", b, data, first_index[b]));
    rd(band_reg(b, RegRingOverruns), data);
    check(data == 0, $sformatf("band %0d: %0d ring overruns", b, data));
    rd(band_reg(b, RegFeRestarts), data);
    check(data[15:0] == 0, $sformatf("band %0d: %0d restarts", b, data[15:0]));
  endtask

  // Feed the models to the newest published block of each band and compare every track.
  task automatic model_catch_up();
    longint pub[Bands];
    for (int b = 0; b < Bands; b++) begin
      published(b, pub[b]);
      feed(b, (pub[b] + 1) * 512);
    end
    foreach (chans[k]) begin
      model_run(k, (pub[chans[k].band] + 1) * 512);
      compare_track(k);
    end
  endtask

  // ==========================================================================
  // COMMAND QUEUE
  // ==========================================================================
  cmd_status_t outcome_of[int];  // by tag
  int unsigned outcomes_popped;

  task automatic push_command(nco_cmd_t c, axi_resp_e resp = RespOkay);
    wr(RegCmdCtrl, {c.tag, 2'b0, c.mode, 1'b0, c.set_mode, c.set_code_step, c.set_carr_step,
                    1'b0, c.channel});
    wr(RegCmdIndexLo, c.index[31:0]);
    wr(RegCmdIndexHi, c.index[63:32]);
    wr(RegCmdCarrStep, c.carr_step);
    wr(RegCmdCodeStepLo, c.code_step[31:0]);
    wr(RegCmdCodeStepHi, {16'b0, c.code_step[47:32]});
    wr(RegCmdCarrAdjust, c.carr_adjust);
    wr(RegCmdCodeAdjustLo, c.code_adjust[31:0]);
    wr(RegCmdCodeAdjustHi, {13'b0, c.code_adjust[50:32]});
    wr(RegCmdPush, 32'h1, resp);
  endtask

  // Pop every waiting outcome into outcome_of. Tags are unique within a test.
  task automatic pop_outcomes();
    logic [31:0] head;
    logic [31:0] lo, hi;
    forever begin
      rd(RegCmdStatus, head);
      if (!head[0]) break;
      rd(RegCmdStatusIndexLo, lo);
      rd(RegCmdStatusIndexHi, hi);
      wr(RegCmdStatusPop, 32'h1);
      begin
        cmd_status_t s;
        s.tag = head[31:16];
        s.channel = channel_t'(head[14:8]);
        s.status = cmd_status_e'(head[6:4]);
        s.index = {hi, lo};
        check(!outcome_of.exists(int'(s.tag)), $sformatf("second outcome for tag %0d", s.tag));
        outcome_of[int'(s.tag)] = s;
        outcomes_popped++;
      end
    end
  endtask

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================
  int unsigned rand_state = 32'h2468ace1;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  // ==========================================================================
  // COMMON SETUPS
  // ==========================================================================
  // Both bands carry the 127-chip code (band 0 at L1, band 1 at L5), so every channel dumps
  // every 124 us of one code period per integration.
  task automatic short_code_bands(real ppm0, real ppm1, int seed);
    string args;
    u_rf0.set_ppm(ppm0);
    u_rf1.set_ppm(ppm1);
    args = $sformatf("--seed %0d --ppm %f --mem cn0=54,dopp=700,code=20.2,carrier=1575.42e6,ppb=1,chips=%s",
                     seed, ppm0, short_chips());
    check(u_rf0.use_generator(args) == 0, "band 0 generator");
    args = $sformatf("--seed %0d --ppm %f --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=%s",
                     seed + 1, ppm1, short_chips());
    check(u_rf1.use_generator(args) == 0, "band 1 generator");
    for (int b = 0; b < Bands; b++) begin
      fe_cfg[b] = '0;
      fe_cfg[b].gain = 8'd32;
    end
    fe_cfg[0].dc_enable = 1'b1;
    fe_cfg[0].dc_shift = 5'd12;
  endtask

  function automatic chan_cfg_t short_cfg(int b, chan_mode_e mode, int periods, longint start_block,
                                          longint generator_base = 0);
    real ppm = (b == 0) ? u_rf0.ppm : u_rf1.ppm;
    chandle generator = (b == 0) ? u_rf0.generator : u_rf1.generator;
    return truth_cfg(generator, 0, ppm, (b == 0) ? 1575.42e6 : 1176.45e6,
                     (b == 0) ? 700.0 : -900.0, short_code(), mode, periods, start_block,
                     generator_base);
  endfunction

  // Read the dump ring and compare with the model every period cycles until band 0 reaches
  // index upto.
  task automatic run_and_compare(longint upto, int unsigned period = 20_000);
    while (u_rf0.index < upto) begin
      repeat (period) @(posedge clk);
      read_ring(0);
      model_catch_up();
    end
  endtask

  // Every track that has not been stopped must have dumps up to four blocks before the end.
  task automatic finish_all();
    longint pub[Bands];
    read_ring(0);
    model_catch_up();
    for (int b = 0; b < Bands; b++) published(b, pub[b]);
    foreach (chans[k]) begin
      if (chans[k].complete > (pub[chans[k].band] - 4) * 512)
        chans[k].complete = (pub[chans[k].band] - 4) * 512;
      finish_track(k);
    end
  endtask
