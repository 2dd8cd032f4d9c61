module tb_top_smoke;

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_gen_dpi::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam longint WatchdogCycles = 4_000_000;
  localparam longint RunSamples = 112_000;  // band-0 samples before the records are read
  localparam longint StartBlock = 4;
  localparam int unsigned MemoryCodeBase = 200;  // code RAM word of the memory copy of the short code
  localparam int unsigned Bands = 2;
  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;
  localparam string Band0Args = {
    "--seed 21 --ppm 100 --ca prn=5,cn0=50,dopp=1500,code=966.3 ",
    "--ca prn=12,cn0=47,dopp=-2200,code=600.6"
  };
  localparam string Band1Args = "--seed 22 --ppm -100 --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=";

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [31:0] ChanBlock = 32'h0001_0000;
  localparam logic [31:0] AcqBlock = 32'h0002_0000;
  localparam logic [31:0] TrackBlock = 32'h0003_0000;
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
  localparam logic [31:0] RegLoopGain = 32'h284;  // eight gains in the order of loop_coef_t
  localparam logic [31:0] RegLoopWrite = 32'h2A4;
  localparam logic [31:0] RegLoopStatus = 32'h2A8;
  localparam logic [31:0] RegLoopStale = 32'h2AC;
  localparam logic [31:0] RegIntStatus = 32'h2C0;
  localparam logic [31:0] RegIntEnable = 32'h2C4;
  localparam int unsigned IntCommitDone = 5;

  localparam logic [31:0] CodeWindow = 32'h8000;

  // register table of the C header
  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessWo = 4;
  localparam int unsigned AccessW1c = 3;

  import "DPI-C" function int nen_chan_reg_count();
  import "DPI-C" function string nen_chan_reg_name(input int i);
  import "DPI-C" function int unsigned nen_chan_reg_offset(input int i);
  import "DPI-C" function int unsigned nen_chan_reg_access(input int i);
  import "DPI-C" function int unsigned nen_chan_reg_reset(input int i);
  import "DPI-C" function int unsigned nen_chan_reg_mask(input int i);

  // record ring in host memory
  localparam logic [63:0] DumpRingBase = 64'h0000_0040_0010_0000;
  localparam int unsigned DumpRingLog2 = 16;
  localparam longint DumpRingBytes = 64'd1 << DumpRingLog2;
  localparam logic [31:0] RegId = 32'h000;
  localparam logic [31:0] RegRingCtrl = 32'h300;  // ring 0, the dump ring
  localparam logic [31:0] RegRingBaseLo = 32'h304;
  localparam logic [31:0] RegRingBaseHi = 32'h308;
  localparam logic [31:0] RegRingSize = 32'h30C;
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

  function automatic real ppm_of(int b);
    return (b == 0) ? 100.0 : -100.0;
  endfunction

  function automatic real carrier_of(int b);
    return (b == 0) ? 1575.42e6 : 1176.45e6;
  endfunction

  function automatic real doppler_of(int b);
    return (b == 0) ? 1500.0 : -900.0;
  endfunction

  // ==========================================================================
  // CLOCKS, RESET AND DUT
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;

  always #(1302.083ps) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [Bands-1:0] sample_clk;
  logic [Bands-1:0] sample_rst_n;
  logic [Bands-1:0] rf_valid;
  sample_t rf_sample[Bands];
  logic [Bands-1:0][SampleRailWidth-1:0] rf_i;
  logic [Bands-1:0][SampleRailWidth-1:0] rf_q;

  nen_rf_driver #(
      .PPM (100.0),
      .SEED(3)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (sample_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .PPM (-100.0),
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
  logic                          pps;
  logic      [PpsErrorWidth-1:0] pps_error;
  logic      [              5:0] irq;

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
      .event_i      ('0),
      .pps_o        (pps),
      .pps_error_o  (pps_error),
      .irq_o        (irq)
  );

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  int unsigned checks;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction

  // The acquisition and tracking interrupt enables keep their reset value, so lines 4 and 5 must
  // stay low.
  always @(posedge clk) begin
    if (rst_n && irq[5:4] != 2'b00) $fatal(1, "[cycle %0d] interrupt line 4 or 5 raised", cycle);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

  task automatic wr(logic [31:0] addr, logic [31:0] data, axi_resp_e resp = RespOkay);
    u_host.write(addr, data, resp);
  endtask

  task automatic rd(logic [31:0] addr, output logic [31:0] data, input axi_resp_e resp = RespOkay);
    u_host.read(addr, data, resp);
  endtask

  function automatic logic [31:0] band_reg(int b, logic [31:0] offset);
    return ChanBlock + BandPage * b + offset;
  endfunction

  // ==========================================================================
  // CHANNELS
  // ==========================================================================
  typedef struct {
    int          channel;
    int          band;
    chan_cfg_t   cfg;
    loop_coef_t  coef;
    int          generation;
    longint      limit;       // integrations closing before it must be in host memory
    int unsigned min_dumps;
    chandle      model;
    nco_cmd_t    cmds[$];     // host commands, given to the model too
    dump_t       hw[$];
    dump_t       want[$];
  } chan_t;

  chan_t chans[$];
  chandle fe_model[Bands];
  chandle ring_model[Bands];
  chandle loop_model;
  fe_cfg_t fe_cfg[Bands];

  function automatic code_cfg_t ca_code(int unsigned prn_taps);
    code_cfg_t code = CodeCfgGpsCa;
    code.g2_output = LfsrWidth'(prn_taps);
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

  // The same 127 chips as a memory code, so a lane reads the code RAM through its slice.
  function automatic code_cfg_t memory_code();
    code_cfg_t code = '0;
    code.source = CodeMemory;
    code.memory_base = CodeRamAddrWidth'(MemoryCodeBase);
    code.length = 16'd127;
    return code;
  endfunction

  function automatic logic [63:0] memory_code_word(int w);
    logic [63:0] word = '0;
    for (int j = 0; j < 64; j++) begin
      if (64 * w + j < 127) word[j] = model_code_chip(short_code(), 1'b0, 64 * w + j) != 0;
    end
    return word;
  endfunction

  function automatic real frac_of(real x);
    return x - $floor(x);
  endfunction

  // Start state from the generator's truth at the first sample of the start block.
  function automatic chan_cfg_t truth_cfg(int b, chandle generator, int signal, code_cfg_t code,
                                          chan_mode_e mode, int periods, longint start_block);
    chan_cfg_t cfg = '0;
    longint first = start_block * 512;
    real fs = SampleRate * (1.0 + ppm_of(b) * 1.0e-6);
    real chips = nen_gen_dpi_code_phase(generator, signal, first);
    real cycles = nen_gen_dpi_carrier_phase(generator, signal, first);
    real length = real'(code.length);
    real position = chips - length * $floor(chips / length);
    cfg.code = code;
    default_taps(cfg);
    cfg.mode = mode;
    cfg.int_periods = IntPeriodsWidth'(periods);
    cfg.first_dump_epoch = 32'd1;
    cfg.carr_step = CarrPhaseWidth'(longint'(doppler_of(b) / fs * 4294967296.0));
    cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
    cfg.code_step = CodeFracWidth
        '(longint'(ChipRate * (1.0 + doppler_of(b) / carrier_of(b)) / fs * 281474976710656.0));
    cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
    cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
    cfg.secondary_index = '0;
    cfg.start_block = block_num_t'(start_block);
    cfg.code_state = model_code_state_at(cfg.code, int'(cfg.code_chip) - WindowBehind, 0);
    return cfg;
  endfunction

  `include "nen_chan_setup.svh"

  // ==========================================================================
  // HOST SEQUENCES
  // ==========================================================================
  task automatic fe_setup(int b, fe_cfg_t c);
    logic [31:0] data;
    wr(band_reg(b, RegFeDc), {19'b0, 3'b0, c.dc_shift, 7'b0, c.dc_enable});
    wr(band_reg(b, RegFeBlank), {31'b0, c.blank_enable});
    wr(band_reg(b, RegFeBlankLevel), {c.blank_hold, c.blank_threshold});
    wr(band_reg(b, RegFeNotch0), {
       19'b0, c.notch[0].step_shift, 1'b0, c.notch[0].pole_shift, 3'b0, c.notch[0].enable});
    wr(band_reg(b, RegFeNotch1), {
       19'b0, c.notch[1].step_shift, 1'b0, c.notch[1].pole_shift, 3'b0, c.notch[1].enable});
    wr(band_reg(b, RegFeGain), {24'b0, c.gain});
    wr(band_reg(b, RegFeAgcWindow), {8'b0, c.agc_window});
    rd(band_reg(b, RegFeBlankLevel), data);
    check(data == {c.blank_hold, c.blank_threshold}, $sformatf(
          "band %0d blank level reads %h", b, data));
    rd(band_reg(b, RegFeNotch0), data);
    check(
        data[12:0] == {c.notch[0].step_shift, 1'b0, c.notch[0].pole_shift, 3'b0, c.notch[0].enable},
        $sformatf("band %0d notch 0 reads %h", b, data));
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
    rd(ChanBlock + RegLoopGain + 4 * 5, data);
    check(data == {10'b0, coef.dll_prop.shift, coef.dll_prop.mant}, $sformatf(
          "DLL gain reads %h", data));
    wr(ChanBlock + RegLoopWrite, 32'(channel));
    do rd(ChanBlock + RegLoopStatus, data); while (data[0]);
  endtask

  // Code RAM words written through the host window read back unchanged.
  task automatic code_ram_check();
    logic [31:0] data;
    for (int w = 0; w < 2; w++) begin
      logic [63:0] word = memory_code_word(w);
      wr(ChanBlock + CodeWindow + 8 * (MemoryCodeBase + w), word[31:0]);
      wr(ChanBlock + CodeWindow + 8 * (MemoryCodeBase + w) + 4, word[63:32]);
    end
    for (int w = 0; w < 8; w++) begin
      int unsigned word = 4000 + 13 * w;
      wr(ChanBlock + CodeWindow + 8 * word, 32'h1357_0000 + w);
      wr(ChanBlock + CodeWindow + 8 * word + 4, 32'hace0_0000 + 7 * w);
    end
    for (int w = 7; w >= 0; w--) begin
      int unsigned word = 4000 + 13 * w;
      rd(ChanBlock + CodeWindow + 8 * word + 4, data);
      check(data == 32'hace0_0000 + 7 * w, $sformatf("code word %0d high reads %h", word, data));
      rd(ChanBlock + CodeWindow + 8 * word, data);
      check(data == 32'h1357_0000 + w, $sformatf("code word %0d low reads %h", word, data));
    end
  endtask

  // Every register of the header has its reset value, its access type and its writable bits, with
  // the bands still held in reset.
  task automatic map_check();
    logic [31:0] data;
    for (int i = 0; i < nen_chan_reg_count(); i++) begin
      string name = nen_chan_reg_name(i);
      logic [31:0] addr = ChanBlock + nen_chan_reg_offset(i);
      int unsigned access = nen_chan_reg_access(i);
      logic [31:0] reset = nen_chan_reg_reset(i);
      logic [31:0] mask = nen_chan_reg_mask(i);
      if (access == AccessWo) begin
        rd(addr, data, RespSlverr);
        continue;
      end
      rd(addr, data);
      check(data == reset, $sformatf("%s reads %h after reset, header says %h", name, data, reset));
      if (access == AccessRw) begin
        wr(addr, '1);
        rd(addr, data);
        check(data == mask, $sformatf(
              "%s reads %h with every bit written, header mask %h", name, data, mask));
        wr(addr, reset);
      end else if (access != AccessW1c) begin
        wr(addr, 32'h0, RespSlverr);
      end
    end
  endtask

  // Both register blocks answer through the decoder, and unmapped, read-only, write-only and
  // refused accesses answer SLVERR and change nothing.
  // NCO COMMANDS
  cmd_status_t cmd_outcomes[int];  // by tag

  task automatic push_command(nco_cmd_t c);
    wr(RegCmdCtrl, {
       c.tag, 2'b0, 2'(c.mode), 1'b0, c.set_mode, c.set_code_step, c.set_carr_step, 1'b0, c.channel
       });
    wr(RegCmdIndexLo, c.index[31:0]);
    wr(RegCmdIndexHi, c.index[63:32]);
    wr(RegCmdCarrStep, c.carr_step);
    wr(RegCmdCodeStepLo, c.code_step[31:0]);
    wr(RegCmdCodeStepHi, 32'(c.code_step[CodeFracWidth-1:32]));
    wr(RegCmdCarrAdjust, c.carr_adjust);
    wr(RegCmdCodeAdjustLo, c.code_adjust[31:0]);
    wr(RegCmdCodeAdjustHi, 32'(c.code_adjust[CodeAdjWidth-1:32]));
    wr(RegCmdPush, 32'h0);
  endtask

  // Every outcome waiting in the status FIFO, read and removed.
  task automatic read_outcomes(int expected);
    logic [31:0] data;
    cmd_status_t outcome;
    int polls = 0;
    do begin
      rd(RegCmdLevel, data);
      polls++;
      check(polls < 1000, $sformatf("%0d command outcomes of %0d", data[23:16], expected));
    end while (int'(data[23:16]) < expected);
    for (int n = 0; n < expected; n++) begin
      rd(RegCmdStatus, data);
      check(data[0], "command outcome not valid");
      outcome = '0;
      outcome.tag = data[31:16];
      outcome.channel = channel_t'(data[14:8]);
      outcome.status = cmd_status_e'(data[6:4]);
      rd(RegCmdStatusIndexLo, data);
      outcome.index[31:0] = data;
      rd(RegCmdStatusIndexHi, data);
      outcome.index[63:32] = data;
      wr(RegCmdStatusPop, 32'h0);
      check(!cmd_outcomes.exists(int'(outcome.tag)), $sformatf(
            "two outcomes for tag %h", outcome.tag));
      cmd_outcomes[int'(outcome.tag)] = outcome;
    end
    rd(RegCmdStatus, data);
    check(data == 0, $sformatf("command status %h with no outcome left", data));
  endtask

  task automatic error_check();
    logic [31:0] data;
    rd(RegId, data);
    check(data == 32'h4E454E41, $sformatf("ID reads %h", data));
    // acquisition window: idle status, a staging register, refused accesses
    rd(AcqBlock + 32'h044, data);
    check(data == 0, $sformatf("acquisition status reads %h after reset", data));
    rd(AcqBlock + 32'h048, data);
    check(data == 0, $sformatf("acquisition jobs done reads %h after reset", data));
    wr(AcqBlock + 32'h01C, 32'hA5C3_0F1E);
    rd(AcqBlock + 32'h01C, data);
    check(data == 32'hA5C3_0F1E, $sformatf("acquisition Doppler step reads %h", data));
    wr(AcqBlock + 32'h01C, 32'h0);
    rd(AcqBlock + 32'h020, data);
    check(data == 0, $sformatf("acquisition search settings read %h after reset", data));
    rd(AcqBlock + 32'h040, data, RespSlverr);
    check(data == 0, $sformatf("acquisition push reads %h with its error", data));
    wr(AcqBlock + 32'h044, 32'h1, RespSlverr);
    rd(AcqBlock + 32'h058, data, RespSlverr);
    check(data == 0, $sformatf("unmapped acquisition offset reads %h", data));
    // a push of the reset staging (no bins, no points) is illegal and leaves the queue empty
    wr(AcqBlock + 32'h040, 32'h0, RespSlverr);
    rd(AcqBlock + 32'h044, data);
    check(data == 0, $sformatf("acquisition status reads %h after a refused push", data));
    // tracking window: identification, settings, epoch status, refused accesses
    rd(TrackBlock + 32'h000, data);
    check(data == 32'h4E4C_434B, $sformatf("tracking ID reads %h", data));
    rd(TrackBlock + 32'h080, data);
    check(data == 32'h4000_1A00, $sformatf("lock threshold reads %h after reset", data));
    rd(TrackBlock + 32'h200 + 4 * 5, data);
    check(data == 32'h0000_0C14, $sformatf("channel 5 lock settings read %h after reset", data));
    rd(TrackBlock + 32'h090, data);
    check(data == 0, $sformatf("%0d epoch sets completed with no schedule", data));
    rd(TrackBlock + 32'h098, data);
    check(data == 0, $sformatf("epoch band status %h without a band reset", data));
    wr(TrackBlock + 32'h000, 32'h1, RespSlverr);
    wr(TrackBlock + 32'h200 + 4 * 5, 32'd21, RespSlverr);
    rd(TrackBlock + 32'h200 + 4 * 5, data);
    check(data == 32'h0000_0C14, $sformatf("refused bit period changed channel 5 to %h", data));
    rd(32'h0003_FFFC, data, RespSlverr);
    check(data == 0, $sformatf("unmapped tracking offset reads %h", data));
    // beyond every window
    rd(32'h0004_0000, data, RespSlverr);
    wr(32'h8000_0000, 32'h1, RespSlverr);
    rd(ChanBlock + 32'h0300, data, RespSlverr);
    rd(ChanBlock + RegChCommit, data, RespSlverr);
    wr(ChanBlock + RegLoopStale, 32'h0, RespSlverr);
    wr(band_reg(0, RegFeDropped), 32'h5, RespSlverr);
    wr(ChanBlock + RegChCommit, {22'b0, 2'd3, 8'd0}, RespSlverr);
    wr(ChanBlock + RegChCommit, {22'b0, 2'd0, 8'd72}, RespSlverr);
    u_host.write(ChanBlock + RegChCarrStep, 32'h1234_5678, RespSlverr, 4'b0011);
    rd(ChanBlock + RegChCode, data);
    check(data == {16'd1023, 16'd0}, $sformatf("code staging after reset reads %h", data));
    rd(ChanBlock + RegChCarrStep, data);
    check(data == 0, $sformatf("partial write changed the carrier step to %h", data));
    rd(band_reg(1, RegFeGain), data);
    check(data == 32'd32, $sformatf("band 1 gain after reset reads %0d", data));
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  block_flags_t model_block_flags[Bands];
  longint fed[Bands];  // next index to give the front-end model

  function automatic byte unsigned rf_byte(int b, longint k);
    return (b == 0) ? u_rf0.sample_at(k) : u_rf1.sample_at(k);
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
                               int'(model_block_flags[b].blanked), 0);
          model_block_flags[b] = '0;
        end
      end
      fed[b]++;
    end
  endfunction

  // The model tracks of one channel run one after the other, each from its own loop commit.
  int model_outcomes = 0;

  function automatic void run_model(int k, longint upto);
    dump_t d;
    loop_update_t u;
    int r;
    chans[k].model = nen_model_chan_new(chans[k].channel);
    check(model_chan_start(chans[k].model, chans[k].cfg) == 0, "model start");
    nen_model_chan_set_generation(chans[k].model, chans[k].generation);
    foreach (chans[k].cmds[i]) begin
      check(model_command(chans[k].model, chans[k].cmds[i]) == 0, $sformatf(
            "channel %0d: model refused command %h", chans[k].channel, chans[k].cmds[i].tag));
    end
    if (chans[k].cfg.mode != ModeVector) begin
      model_loop_coef(loop_model, chans[k].channel, chans[k].coef);
      nen_model_loop_commit(loop_model, chans[k].channel, chans[k].generation);
    end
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
    begin
      int tag;
      int status;
      longint index;
      while (nen_model_outcome_pop(
          chans[k].model, tag, status, index
      ) != 0) begin
        check(cmd_outcomes.exists(tag), $sformatf("model outcome for tag %h not in hardware", tag));
        if (cmd_outcomes.exists(tag)) begin
          check(
              int'(cmd_outcomes[tag].status) == status && longint'(cmd_outcomes[tag].index) == index &&
                int'(cmd_outcomes[tag].channel) == chans[k].channel,
              $sformatf(
              "command %h: %s at %0d on channel %0d, model %0d at %0d",
              tag,
              cmd_outcomes[tag].status.name(),
              cmd_outcomes[tag].index,
              cmd_outcomes[tag].channel,
              status,
              index
              ));
          model_outcomes++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // RECORDS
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

  int unsigned records_read;

  task automatic ring_setup();
    logic [31:0] data;
    wr(RegRingBaseLo, DumpRingBase[31:0]);
    wr(RegRingBaseHi, DumpRingBase[63:32]);
    wr(RegRingSize, DumpRingLog2);
    wr(RegRingCtrl, 32'h1);
    rd(RegRingStatus, data);
    check(data[1:0] == 2'd1, $sformatf("dump ring status %h after enable", data));
  endtask

  task automatic read_dump_ring();
    logic [31:0] wr_ptr;
    logic [31:0] data;
    rd(RegRingWrPtr, wr_ptr);
    rd(RegRingDropped, data);
    check(data == 0, $sformatf("dump ring dropped %0d records", data));
    check(wr_ptr % 64 == 0 && wr_ptr <= DumpRingBytes, $sformatf(
          "dump ring write pointer %h", wr_ptr));
    for (longint offset = 0; offset < longint'(wr_ptr); offset += 64) begin
      record_t r;
      bit [15:0] seq;
      dump_t d;
      bit found = 1'b0;
      for (int beat = 0; beat < RecordBeats; beat++)
      r[beat] = u_mem.read_beat(DumpRingBase + offset + 16 * beat);
      check(r[0][7:0] == 8'h01, $sformatf("record at %0d has type %h", offset, r[0][7:0]));
      d = decode_dump(r, seq);
      check(seq == 16'(records_read), $sformatf(
            "record at %0d has sequence %0d, expected %0d", offset, seq, records_read));
      check(r[0][39] == (d.channel >= 36), $sformatf("record at %0d has band %0d", offset, r[0][39]
            ));
      foreach (chans[k]) begin
        if (chans[k].channel == int'(d.channel) && chans[k].generation == int'(d.generation)) begin
          chans[k].hw.push_back(d);
          found = 1'b1;
        end
      end
      check(found, $sformatf(
            "dump of channel %0d generation %0d, which was never started", d.channel, d.generation
            ));
      records_read++;
    end
  endtask

  function automatic longint power(acc_pair_t a);
    return longint'(a.i) * longint'(a.i) + longint'(a.q) * longint'(a.q);
  endfunction

  function automatic void compare(int k, longint complete);
    int unsigned matched = 0;
    check(chans[k].hw.size() <= chans[k].want.size(), $sformatf(
          "channel %0d: %0d dumps in host memory, model has %0d",
          chans[k].channel,
          chans[k].hw.size(),
          chans[k].want.size()
          ));
    foreach (chans[k].hw[j]) begin
      dump_t got = chans[k].hw[j];
      dump_t want = chans[k].want[j];
      check(
          got.channel == want.channel && got.generation == want.generation && got.mode == want.mode,
          $sformatf(
          "channel %0d dump %0d: gen %0d mode %0d, model gen %0d mode %0d",
          chans[k].channel,
          j,
          got.generation,
          got.mode,
          want.generation,
          want.mode
          ));
      check(got.index == want.index && got.dump_count[7:0] == want.dump_count[7:0], $sformatf(
            "channel %0d dump %0d: index %0d count %0d, model index %0d count %0d",
            chans[k].channel,
            j,
            got.index,
            got.dump_count[7:0],
            want.index,
            want.dump_count[7:0]
            ));
      check(got.flags == want.flags, $sformatf(
            "channel %0d dump %0d: flags %p, model %p", chans[k].channel, j, got.flags, want.flags
            ));
      for (int t = 0; t < Taps; t++) begin
        check(got.acc[t] == want.acc[t], $sformatf(
              "channel %0d dump %0d at %0d tap %0d: (%0d, %0d), model (%0d, %0d)",
              chans[k].channel,
              j,
              want.index,
              t,
              got.acc[t].i,
              got.acc[t].q,
              want.acc[t].i,
              want.acc[t].q
              ));
      end
      // From the second dump on the integrations are whole, and the channel must be on the signal.
      if (j > 0) begin
        longint prompt = power(got.acc[TapPrompt]);
        check(prompt > 4 * power(got.acc[TapNoise]) && prompt > power(got.acc[TapEarly]
              ) && prompt > power(got.acc[TapLate]), $sformatf(
              "channel %0d dump %0d: prompt power %0d not above the other taps",
              chans[k].channel,
              j,
              prompt
              ));
      end
      matched++;
      if ($test$plusargs("trace"))
        $display(
            "  ch %0d dump %0d at %0d: E (%0d, %0d) P (%0d, %0d) L (%0d, %0d) N (%0d, %0d)",
            got.channel,
            j,
            got.index,
            got.acc[TapEarly].i,
            got.acc[TapEarly].q,
            got.acc[TapPrompt].i,
            got.acc[TapPrompt].q,
            got.acc[TapLate].i,
            got.acc[TapLate].q,
            got.acc[TapNoise].i,
            got.acc[TapNoise].q
        );
    end
    // every integration that closed well before the records were read must be in host memory
    foreach (chans[k].want[j]) begin
      if (longint'(chans[k].want[j].index) < complete) begin
        check(j < chans[k].hw.size(), $sformatf(
              "channel %0d: model dump %0d at %0d missing from host memory",
              chans[k].channel,
              j,
              chans[k].want[j].index
              ));
      end
    end
    $display("channel %0d generation %0d (band %0d, %s): %0d dumps bit-exact, model %0d",
             chans[k].channel, chans[k].generation, chans[k].band, chans[k].cfg.mode.name(),
             matched, chans[k].want.size());
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    string chips;
    chan_t c;
    logic [31:0] data;
    longint first_index[Bands];
    longint published[Bands];
    longint stop_block;
    logic [31:0] stale;
    int newest[int];  // newest generation of each channel

    // an edge at time zero, so every asynchronous reset takes effect before the first clock
    #1ps rst_n = 1'b0;

    // IF for both bands, band 1 with the 127-chip code built from the model's sequence
    chips = "";
    for (int j = 0; j < 127; j++)
    chips = {chips, (model_code_chip(short_code(), 1'b0, j) != 0) ? "1" : "0"};
    check(u_rf0.use_generator(Band0Args) == 0, "band 0 generator");
    check(u_rf1.use_generator({Band1Args, chips}) == 0, "band 1 generator");

    // front-end settings, the same for hardware and model
    fe_cfg[0] = '0;
    fe_cfg[0].dc_enable = 1'b1;
    fe_cfg[0].dc_shift = 5'd12;
    fe_cfg[0].notch[0] = '{enable: 1'b1, pole_shift: 3'd3, step_shift: 5'd10};
    fe_cfg[0].gain = 8'd40;
    fe_cfg[0].agc_window = 24'd4096;
    fe_cfg[1] = '0;
    fe_cfg[1].dc_enable = 1'b1;
    fe_cfg[1].dc_shift = 5'd10;
    fe_cfg[1].blank_enable = 1'b1;
    fe_cfg[1].blank_threshold = 16'd200;
    fe_cfg[1].blank_hold = 16'd2;
    fe_cfg[1].gain = 8'd32;
    for (int b = 0; b < Bands; b++) begin
      fe_model[b]   = nen_model_fe_new();
      ring_model[b] = nen_model_ring_new();
      model_fe_commit(fe_model[b], fe_cfg[b]);
    end
    loop_model = nen_model_loop_new();

    // channels: C/A PRN 5 on band 0 in vector and scalar mode, the short code on band 1 likewise,
    // read from the code RAM on the vector channel
    for (int w = 0; w < 2; w++) nen_model_code_ram_write(MemoryCodeBase + w, memory_code_word(w));
    c.generation = 1;
    c.limit = 64'h7fff_ffff_ffff_ffff;
    c.channel = 0;
    c.band = 0;
    c.min_dumps = 3;
    c.cfg = truth_cfg(0, u_rf0.generator, 0, ca_code(14'h0101), ModeVector, 1, StartBlock);
    chans.push_back(c);
    c.channel = 13;
    c.cfg = truth_cfg(0, u_rf0.generator, 0, ca_code(14'h0101), ModeScalar, 1, StartBlock);
    chans.push_back(c);
    c.channel = 40;
    c.band = 1;
    c.min_dumps = 8;
    c.cfg = truth_cfg(1, u_rf1.generator, 0, memory_code(), ModeVector, 2, StartBlock);
    chans.push_back(c);
    c.channel = 47;
    c.min_dumps = 3;
    c.cfg = truth_cfg(1, u_rf1.generator, 0, short_code(), ModeScalar, 2, StartBlock);
    chans.push_back(c);

    // core out of reset with both bands still held, so the first entry of each band is index 0
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);

    map_check();
    error_check();
    code_ram_check();
    for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
    ring_setup();

    foreach (chans[k]) begin
      if (chans[k].cfg.mode != ModeVector) begin
        chans[k].coef = make_coef(carrier_of(chans[k].band), 1.0e-3);
        write_coef(chans[k].channel, chans[k].coef);
      end
      stage_channel(chans[k].cfg);
      if (k == 0) begin
        wr(ChanBlock + RegIntEnable, 32'(1 << IntCommitDone));
        check(irq[3] == 1'b0, "channel interrupt before any commit");
      end
      commit_channel(chans[k].channel, CommitStart, 1);
      if (k == 0) begin
        check(irq[3] == 1'b1, "no channel interrupt after a commit");
        wr(ChanBlock + RegIntStatus, 32'(1 << IntCommitDone));
        check(irq[3] == 1'b0, "channel interrupt not cleared");
        wr(ChanBlock + RegIntEnable, 32'h0);
      end
    end

    fork
      u_rf0.release_reset();
      u_rf1.release_reset();
    join
    $display("[cycle %0d] bands running", cycle);

    // The drop counter tells which entry each band popped first.
    repeat (2000) @(posedge clk);
    for (int b = 0; b < Bands; b++) begin
      rd(band_reg(b, RegFeDropped), data);
      first_index[b] = longint'(data);
      fed[b] = first_index[b];
      rd(band_reg(b, RegFeCfgIndexLo), data);
      check(longint'(data) == first_index[b], $sformatf(
            "band %0d: settings taken at %0d, first entry %0d", b, data, first_index[b]));
      rd(band_reg(b, RegFeCfgIndexHi), data);
      check(data == 0, "settings index high word");
      rd(band_reg(b, RegBandStatus), data);
      check(data[1] == 1'b0 && data[15:8] == 8'd0, $sformatf(
            "band %0d status %h: no discontinuity and generation 0 expected", b, data));
    end

    // Commands through the queue and both lane slices. Channel 40 takes a step and phase change
    // in the middle of block 40, far ahead of its lane, and the model applies it too. Channel 0
    // gets one for a sample before its start block, which its lane rejects as late.
    begin
      nco_cmd_t command = '0;
      command.channel = channel_t'(40);
      command.tag = 16'h0A01;
      command.index = 64'd40 * 512 + 37;
      command.set_carr_step = 1'b1;
      command.carr_step = chans[2].cfg.carr_step + 32'sd268;
      command.carr_adjust = 32'sh4000_0000;
      command.code_adjust = CodeAdjWidth'(64'sd1 <<< 43);
      push_command(command);
      chans[2].cmds.push_back(command);
      command = '0;
      command.channel = channel_t'(0);
      command.tag = 16'h0B02;
      command.index = 64'd100;
      command.set_carr_step = 1'b1;
      command.carr_step = chans[0].cfg.carr_step;
      push_command(command);
    end

    // Channel 47 stops in mid-run and restarts as a new track a few blocks later. The stop raises
    // its generation to 2 and the start to 3, and the loop engine begins the new track from a
    // reset state. Which of the old track's dumps come before the stop depends on timing.
    while (u_rf1.index < 50_000) @(posedge clk);
    rd(band_reg(1, RegBandPublishedLo), data);
    stop_block = longint'(data);
    commit_channel(47, CommitStop, 2);
    chans[3].limit = (stop_block - 4) * 512;
    c = chans[3];
    c.hw.delete();
    c.want.delete();
    c.generation = 3;
    c.limit = 64'h7fff_ffff_ffff_ffff;
    c.cfg = truth_cfg(1, u_rf1.generator, 0, short_code(), ModeScalar, 2, stop_block + 6);
    stage_channel(c.cfg);
    commit_channel(47, CommitStart, 3);
    chans.push_back(c);
    $display("[cycle %0d] channel 47 restarted at block %0d", cycle, stop_block + 6);

    while (u_rf0.index < RunSamples) @(posedge clk);
    $display("[cycle %0d] reading records", cycle);

    for (int b = 0; b < Bands; b++) begin
      rd(band_reg(b, RegBandPublishedLo), data);
      published[b] = longint'(data);
      rd(band_reg(b, RegBandPublishedHi), data);
      published[b] |= longint'(data) << 32;
      rd(band_reg(b, RegFeDropped), data);
      check(longint'(data) == first_index[b], $sformatf(
            "band %0d dropped %0d entries after its start", b, longint'(data) - first_index[b]));
      rd(band_reg(b, RegFeGaps), data);
      check(data == 0, $sformatf("band %0d: %0d gaps", b, data));
      rd(band_reg(b, RegRingOverruns), data);
      check(data == 0, $sformatf("band %0d: %0d ring overruns", b, data));
      // the first entry was a restart, with overflow samples from the start of its block
      rd(band_reg(b, RegRingFlushes), data);
      check(data == 1, $sformatf("band %0d: %0d ring flushes", b, data));
      rd(band_reg(b, RegFeRestarts), data);
      check(data[15:0] == 0, $sformatf("band %0d: %0d restarts", b, data[15:0]));
      rd(band_reg(b, RegFeOverflows), data);
      check(longint'(data) == first_index[b] % 512, $sformatf(
            "band %0d: %0d overflow samples, first index %0d", b, data, first_index[b]));
    end
    read_dump_ring();
    read_outcomes(2);
    check(cmd_outcomes.exists(16'h0B02
          ) && cmd_outcomes[16'h0B02].status == CmdLate &&
              cmd_outcomes[16'h0B02].index == 64'd100 && cmd_outcomes[16'h0B02].channel == 0,
          "channel 0 command not rejected as late at its sample");
    check(cmd_outcomes.exists(16'h0A01) && cmd_outcomes[16'h0A01].status == CmdApplied,
          "channel 40 command not applied");
    // only a dump of the stopped track that met its stop can be stale
    rd(ChanBlock + RegLoopStale, stale);
    check(stale <= 1, $sformatf("%0d stale loop dumps", stale));
    rd(ChanBlock + RegIntStatus, data);
    check(data[3:0] == '0 && data[4] == (stale != 0), $sformatf(
          "band events %h: no time loss or overrun expected", data[4:0]));

    // model over every sample the hardware has had
    for (int b = 0; b < Bands; b++) feed(b, (published[b] + 1) * 512);
    foreach (chans[k]) begin
      run_model(k, (published[chans[k].band] + 1) * 512);
      compare(k,
              ((published[chans[k].band] - 4) * 512 < chans[k].limit) ?
              (published[chans[k].band] - 4) * 512 : chans[k].limit);
      check(chans[k].hw.size() >= chans[k].min_dumps, $sformatf(
            "channel %0d: only %0d dumps", chans[k].channel, chans[k].hw.size()));
    end

    // The lock unit sees every dump through the merge, so it follows the newest track of each
    // channel.
    foreach (chans[k]) begin
      if (!newest.exists(chans[k].channel) || newest[chans[k].channel] < chans[k].generation) begin
        newest[chans[k].channel] = chans[k].generation;
      end
    end
    foreach (newest[c]) begin
      rd(TrackBlock + 32'h600 + 4 * c, data);
      check(data[23:16] == 8'(newest[c]), $sformatf(
            "lock status of channel %0d reads %h, generation %0d expected", c, data, newest[c]));
    end

    check(model_outcomes == 1, $sformatf(
          "%0d command outcomes compared with the model", model_outcomes));
    $display("%0d records, %0d checks, %0d cycles", records_read, checks, cycle);
    check(checks > 0, "no checks ran");
    $display("PASS");
    $finish;
  end

endmodule
