// Top-level CW interference: notches converge on a tone inside a C/A channel's band and its prompt power recovers.
module tb_top_notch;

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_gen_dpi::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam longint WatchdogCycles = 3_500_000;
  localparam longint RunSamples = 250_000;  // band-0 samples before the records are read
  localparam longint StartBlock = 4;
  localparam int unsigned Bands = 2;
  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;
  localparam real Ppm = 100.0;
  localparam real Doppler = 1500.0;
  int unsigned tone_offset = 700_000;  // Hz above the C/A carrier, +tone_offset=
  real tone_hz;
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

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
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
  localparam logic [31:0] RegLoopGain = 32'h284;  // eight gains in the order of loop_coef_t
  localparam logic [31:0] RegLoopWrite = 32'h2A4;
  localparam logic [31:0] RegLoopStatus = 32'h2A8;
  localparam logic [31:0] RegLoopStale = 32'h2AC;
  localparam logic [31:0] RegIntStatus = 32'h2C0;
  localparam logic [31:0] RegIntEnable = 32'h2C4;
  localparam int unsigned IntCommitDone = 5;

  localparam logic [31:0] CodeWindow = 32'h8000;
  localparam logic [31:0] RegFeNotch0Zero = 32'h3C;
  localparam logic [31:0] RegFeSnapshot = 32'h58;
  localparam logic [31:0] RegFeNotchStatus = 32'h60;
  localparam logic [31:0] RegFeNotch0WeightI = 32'h64;
  localparam logic [31:0] RegFeNotch0WeightQ = 32'h68;
  localparam logic [31:0] RegFeNotch1WeightI = 32'h6C;
  localparam logic [31:0] RegFeNotch1WeightQ = 32'h70;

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

  function automatic real carrier_of(int b);
    return (b == 0) ? 1575.42e6 : 1176.45e6;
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
  logic [Bands-1:0] rf_rst_n;
  logic [Bands-1:0] band_pulse = '1;

  // The drivers hold the band resets low from time zero, which gives an asynchronous reset no edge
  // in simulation. A short pulse high before the core reset supplies that edge.
  assign sample_rst_n = rf_rst_n | band_pulse;
  logic [Bands-1:0] rf_valid;
  sample_t rf_sample[Bands];
  logic [Bands-1:0][SampleRailWidth-1:0] rf_i;
  logic [Bands-1:0][SampleRailWidth-1:0] rf_q;

  // band 1 stays in reset
  nen_rf_driver #(
      .PPM (Ppm),
      .SEED(3)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (rf_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .PPM (-Ppm),
      .SEED(4)
  ) u_rf1 (
      .clk_o   (sample_clk[1]),
      .rst_no  (rf_rst_n[1]),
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
  logic      [              3:0] irq;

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

  function automatic void margin(bit ok, string what, inout int unsigned misses);
    checks++;
    if (!ok) begin
      $display("[cycle %0d] missed: %s", cycle, what);
      misses++;
    end
  endfunction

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
  // CHANNELS AND MODEL RUNS
  // ==========================================================================
  // Three model runs take the same settings: the jammed input as the hardware sees it, the same
  // input without the tone, and the jammed input with both notches off.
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
  } chan_t;

  chan_t chans[$];
  chandle fe_model[Runs];
  chandle ring_model[Runs];
  chandle loop_model[Runs];
  fe_cfg_t fe_cfg[Runs];
  block_flags_t model_block_flags[Runs];
  longint fed;
  chandle clean_generator;
  longint clean_position;

  function automatic code_cfg_t ca_code(int unsigned prn_taps);
    code_cfg_t code = CodeCfgGpsCa;
    code.g2_output = LfsrWidth'(prn_taps);
    return code;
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

  function automatic real ppm_of(int b);
    return (b == 0) ? Ppm : -Ppm;
  endfunction

  function automatic real doppler_of(int b);
    return (b == 0) ? Doppler : 0.0;
  endfunction

  `include "nen_chan_setup.svh"

  // Each run's front end takes its own input from the first entry the hardware popped.
  function automatic void feed(longint upto);
    longint index;
    byte unsigned sample;
    int flags;
    byte unsigned s[Runs];
    while (fed < upto) begin
      s[RunJammed] = u_rf0.sample_at(fed);
      s[RunUnnotched] = s[RunJammed];
      while (clean_position <= fed) begin
        s[RunClean] = nen_gen_dpi_next(clean_generator);
        clean_position++;
      end
      for (int r = 0; r < int'(Runs); r++) begin
        void'(nen_model_fe_entry(
            fe_model[r], fed, 1, int'(signed'(s[r][3:0])), int'(signed'(s[r][7:4]))
        ));
        while (nen_model_fe_pop(
            fe_model[r], index, sample, flags
        ) != 0) begin
          nen_model_ring_write(ring_model[r], index, sample);
          model_block_flags[r].gap |= flags[0];
          model_block_flags[r].overflow |= flags[1];
          model_block_flags[r].blanked |= flags[2];
          if (index % 512 == 511) begin
            nen_model_ring_flags(ring_model[r], index / 512, int'(model_block_flags[r].gap),
                                 int'(model_block_flags[r].overflow), 0,
                                 int'(model_block_flags[r].blanked), 0);
            model_block_flags[r] = '0;
          end
        end
      end
      fed++;
    end
  endfunction

  function automatic void run_model(int k, int r, longint upto);
    dump_t d;
    loop_update_t u;
    int result;
    chans[k].model[r] = nen_model_chan_new(chans[k].channel);
    check(model_chan_start(chans[k].model[r], chans[k].cfg) == 0, "model start");
    nen_model_chan_set_generation(chans[k].model[r], 1);
    if (chans[k].cfg.mode != ModeVector) begin
      model_loop_coef(loop_model[r], chans[k].channel, chans[k].coef);
      nen_model_loop_commit(loop_model[r], chans[k].channel, 1);
    end
    forever begin
      result = nen_model_chan_run(chans[k].model[r], ring_model[r], upto);
      check(result >= 0, $sformatf("channel %0d run %0d: model run failed", chans[k].channel, r));
      while (model_dump_pop(
          chans[k].model[r], d
      )) begin
        chans[k].want[r].push_back(d);
        if (d.mode != ModeVector) begin
          check(model_loop_dump(loop_model[r], d, u) == 1, $sformatf(
                "channel %0d run %0d: no model update", d.channel, r));
          void'(nen_model_chan_update(
              chans[k].model[r],
              int'(u.generation),
              int'(u.carr_correction),
              longint'(signed'(u.code_correction))
          ));
        end
      end
      if (result != RunWait) break;
    end
  endfunction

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
        if (chans[k].channel == int'(d.channel) && d.generation == 8'd1) begin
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

  function automatic real power(acc_pair_t a);
    return real'(a.i) * real'(a.i) + real'(a.q) * real'(a.q);
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // The hardware dumps equal the jammed model run bit for bit. Dumps whose integration starts after
  // the notch converged are summed against the clean run, and the noise tap shows that the tone
  // would have reached the correlators without the notches.
  function automatic void compare(
      int k, longint complete, longint converged_by, inout real prompt_hw, inout real prompt_clean,
      inout real noise_hw, inout real noise_clean, inout real noise_unnotched, inout real worst_db,
      inout int unsigned counted);
    for (int r = 0; r < int'(Runs); r++) begin
      check(chans[k].want[r].size() >= chans[k].hw.size(), $sformatf(
            "channel %0d: run %0d has %0d dumps, hardware %0d",
            chans[k].channel,
            r,
            chans[k].want[r].size(),
            chans[k].hw.size()
            ));
    end
    foreach (chans[k].hw[j]) begin
      dump_t got = chans[k].hw[j];
      dump_t want = chans[k].want[RunJammed][j];
      dump_t clean = chans[k].want[RunClean][j];
      dump_t unnotched = chans[k].want[RunUnnotched][j];
      real   prompt_db;
      check(got.index == want.index && got.flags == want.flags && got.mode == want.mode, $sformatf(
            "channel %0d dump %0d: index %0d flags %p, model index %0d flags %p",
            chans[k].channel,
            j,
            got.index,
            got.flags,
            want.index,
            want.flags
            ));
      for (int t = 0; t < Taps; t++) begin
        check(got.acc[t] == want.acc[t], $sformatf(
              "channel %0d dump %0d tap %0d: (%0d, %0d), model (%0d, %0d)",
              chans[k].channel,
              j,
              t,
              got.acc[t].i,
              got.acc[t].q,
              want.acc[t].i,
              want.acc[t].q
              ));
      end
      // only integrations that start after the notch has converged count
      if (j == 0 || longint'(chans[k].hw[j-1].index) < converged_by) continue;
      prompt_db = db(power(got.acc[TapPrompt]) / power(clean.acc[TapPrompt]));
      $display(
          "channel %0d dump %0d at %0d: prompt %.2f dB from the clean run (%.2f dB without the notches), noise tap %.1f, clean %.1f, without notches %.1f dB",
          chans[k].channel, j, got.index, prompt_db, db(power(unnotched.acc[TapPrompt]) / power(
                                                        clean.acc[TapPrompt])), db(
          power(got.acc[TapNoise]) + 1.0), db(power(clean.acc[TapNoise]) + 1.0), db(
          power(unnotched.acc[TapNoise]) + 1.0));
      if (prompt_db * prompt_db > worst_db * worst_db) worst_db = prompt_db;
      prompt_hw += power(got.acc[TapPrompt]);
      prompt_clean += power(clean.acc[TapPrompt]);
      noise_hw += power(got.acc[TapNoise]);
      noise_clean += power(clean.acc[TapNoise]);
      noise_unnotched += power(unnotched.acc[TapNoise]);
      counted++;
    end
    foreach (chans[k].want[RunJammed][j]) begin
      if (longint'(chans[k].want[RunJammed][j].index) < complete) begin
        check(j < chans[k].hw.size(), $sformatf(
              "channel %0d: model dump %0d missing", chans[k].channel, j));
      end
    end
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    chan_t c;
    logic [31:0] data;
    logic [31:0] zero;
    shortint zero_i;
    shortint zero_q;
    longint first_index;
    longint published;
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

    #1ps rst_n = 1'b0;
    band_pulse = '0;
    void'($value$plusargs("tone_offset=%d", tone_offset));
    tone_hz = Doppler + real'(tone_offset);

    check(u_rf0.use_generator(
          {SignalArgs, $sformatf(" --cw freq=%0d,jn=%0d", longint'(tone_hz), ToneJn)}) == 0,
          "band 0 generator");
    clean_generator = nen_gen_dpi_open(SignalArgs);
    check(clean_generator != null, "clean generator");
    clean_position = 0;

    fe_cfg[RunJammed] = '0;
    fe_cfg[RunJammed].dc_enable = 1'b1;
    fe_cfg[RunJammed].dc_shift = 5'd12;
    fe_cfg[RunJammed].notch[0] = '{
        enable: 1'b1,
        pole_shift: 3'(NotchPole),
        step_shift: 5'(Notch0Step)
    };
    fe_cfg[RunJammed].notch[1] = '{
        enable: 1'b1,
        pole_shift: 3'(NotchPole),
        step_shift: 5'(Notch1Step)
    };
    fe_cfg[RunJammed].gain = 8'd32;
    fe_cfg[RunJammed].agc_window = 24'd4096;
    fe_cfg[RunClean] = fe_cfg[RunJammed];
    fe_cfg[RunUnnotched] = fe_cfg[RunJammed];
    fe_cfg[RunUnnotched].notch = '0;
    for (int r = 0; r < int'(Runs); r++) begin
      fe_model[r]   = nen_model_fe_new();
      ring_model[r] = nen_model_ring_new();
      loop_model[r] = nen_model_loop_new();
      model_fe_commit(fe_model[r], fe_cfg[r]);
      model_block_flags[r] = '0;
    end

    // PRN 5 on channel 0 with the host's NCO, and on channel 13 with its loops closed
    c.channel = 0;
    c.cfg = truth_cfg(0, u_rf0.generator, 0, ca_code(14'h0101), ModeVector, 1, StartBlock);
    chans.push_back(c);
    c.channel = 13;
    c.cfg = truth_cfg(0, u_rf0.generator, 0, ca_code(14'h0101), ModeScalar, 1, StartBlock);
    chans.push_back(c);

    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);

    fe_setup(0, fe_cfg[RunJammed]);
    ring_setup();
    foreach (chans[k]) begin
      if (chans[k].cfg.mode != ModeVector) begin
        chans[k].coef = make_coef(carrier_of(0), 1.0e-3);
        write_coef(chans[k].channel, chans[k].coef);
      end
      stage_channel(chans[k].cfg);
      commit_channel(chans[k].channel, CommitStart, 1);
    end

    u_rf0.release_reset();
    $display("[cycle %0d] band 0 running, tone %0d Hz above the carrier", cycle, tone_offset);
    repeat (2000) @(posedge clk);
    rd(band_reg(0, RegFeDropped), data);
    first_index = longint'(data);
    fed = first_index;

    // CONVERGENCE
    // Both notches start with the first entry, so notch 0 must report convergence once the
    // bound of the front-end chapter has passed, and its zero must sit on the tone.
    while (u_rf0.index < first_index + ConvergenceBound + 64) @(posedge clk);
    rd(band_reg(0, RegFeNotchStatus), data);
    check(data[0], $sformatf(
          "notch 0 not converged %0d samples after its start", u_rf0.index - first_index));
    rd(band_reg(0, RegFeNotch0Zero), zero);
    zero_i = shortint'(zero[15:0]);
    zero_q = shortint'(zero[31:16]);
    tone_cycles = tone_hz / (SampleRate * (1.0 + Ppm * 1.0e-6));
    estimate = $atan2(real'(zero_q), real'(zero_i)) / (2.0 * 3.141592653589793);
    $display(
        "[cycle %0d] notch 0 converged by sample %0d: zero (%0d, %0d), %.0f Hz against %.0f Hz",
        cycle, u_rf0.index - first_index, zero_i, zero_q,
        estimate * SampleRate * (1.0 + Ppm * 1.0e-6), tone_hz);
    check(estimate > tone_cycles - 1.0e-4 && estimate < tone_cycles + 1.0e-4, $sformatf(
          "notch 0 frequency %.6f cycles per sample, tone %.6f", estimate, tone_cycles));

    while (u_rf0.index < RunSamples) @(posedge clk);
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
    published = longint'(data);
    read_dump_ring();

    feed((published + 1) * 512);
    foreach (chans[k]) begin
      for (int r = 0; r < int'(Runs); r++) run_model(k, r, (published + 1) * 512);
      compare(k, (published - 4) * 512, first_index + ConvergenceBound, prompt_hw, prompt_clean,
              noise_hw, noise_clean, noise_unnotched, worst_db, counted);
    end
    check(counted >= 6, $sformatf("only %0d whole dumps after convergence", counted));
    $display(
        "over %0d dumps: prompt %.2f dB (worst dump %.2f dB) and noise tap %.2f dB from the clean run, noise tap %.2f dB without the notches",
        counted, db(prompt_hw / prompt_clean), worst_db, db(noise_hw / noise_clean), db(
        noise_unnotched / noise_clean));

    // every margin is reported before the verdict
    misses = 0;
    margin(db(prompt_hw / prompt_clean) > -PromptMarginDb && db(prompt_hw / prompt_clean
           ) < PromptMarginDb, "prompt power not recovered", misses);
    margin(worst_db > -DumpMarginDb && worst_db < DumpMarginDb,
           "a dump's prompt power off by more than the margin", misses);
    margin(db(noise_hw / noise_clean) < NoiseMarginDb, "noise tap above the clean run", misses);
    margin(db(noise_unnotched / noise_clean) > UnnotchedNoiseDb,
           "the tone does not reach the correlators without the notches", misses);
    check(misses == 0, $sformatf("%0d margins missed", misses));

    $display("%0d records, %0d checks, %0d cycles", records_read, checks, cycle);
    check(checks > 0, "no checks ran");
    $display("PASS");
    $finish;
  end

endmodule
