module tb_top_lock;

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_gen_dpi::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int unsigned Bands = 2;
  localparam int unsigned IrqLines = 6;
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

  // Five C/A signals from 30 to 50 dB-Hz, each with a code epoch about 12 us after the start block.
  // In the long run the 50 dB-Hz one carries alternating data bits, whose first edge falls at the
  // first code epoch after the start.
  localparam real SetCn0[Signals] = '{30.0, 35.0, 40.0, 45.0, 50.0};
  localparam real Doppler[Signals] = '{-2500.0, -1200.0, 300.0, 1700.0, 2900.0};
  localparam int Prn[Signals] = '{1, 2, 3, 4, 5};
  localparam int PrnStages[Signals][2] = '{'{2, 6}, '{3, 7}, '{4, 8}, '{5, 9}, '{1, 9}};
  localparam real CodeAtZero = 968.0;
  localparam real DataCodeAtZero = 19.0 * 1023.0 + 968.0;
  localparam string DataBits = "0101010101010101010101010101010101010101";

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
  localparam logic [31:0] TrackLocked = 32'h0A0;
  localparam logic [31:0] TrackChanCfg = 32'h200;
  localparam logic [31:0] TrackChanEstimate = 32'h400;
  localparam logic [31:0] TrackChanStatus = 32'h600;
  localparam int CnThreshold = 40 * 256;  // 2^-8 dB-Hz
  localparam int PliThreshold = 16'h4000;

  bit long_run;
  longint watchdog_cycles;
  bit signal_gone;
  longint removed_at;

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
      .SEED(23)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (sample_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .PPM (-100.0),
      .SEED(24)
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
  logic      [   IrqLines-1:0]   irq;

  nen_axil_host #(
      .SEED(27)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  nen_axi_mem #(
      .SEED(28)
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

  initial begin
    long_run = $test$plusargs("long");
    watchdog_cycles = long_run ? 64'd60_000_000 : 64'd3_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

  `include "top_host.svh"

  // ==========================================================================
  // MODEL
  // ==========================================================================
  import "DPI-C" function void lock_top_reset();
  import "DPI-C" function void lock_top_cfg(input int pli_threshold, input int cn0_threshold, input int sync_minimum,
                                            input int sync_margin, input int slip_shift, input int record_bits);
  import "DPI-C" function void lock_top_channel(input int channel, input int bit_period, input int window);
  import "DPI-C" function int lock_top_dump(input int channel, input int generation, input longint index,
                                            input int code_epoch, input int flags, input int prompt_i,
                                            input int prompt_q, input int noise_i, input int noise_q);
  import "DPI-C" function longint lock_top_record_word(input int word);
  import "DPI-C" function int lock_top_status(input int channel, input int field);

  typedef struct {
    int         channel;
    chan_cfg_t  cfg;
    loop_coef_t coef;
    chandle     model;
    int         dumps;
    int         windows;
  } chan_t;

  chan_t chans[Signals];
  chandle fe_model;
  chandle ring_model;
  chandle loop_model;
  longint fed;
  block_flags_t model_block_flags;
  logic [63:0] want_records[$][4];

  function automatic void feed(longint upto);
    longint index;
    byte unsigned sample;
    int flags;
    while (fed < upto) begin
      byte unsigned s = u_rf0.sample_at(fed);
      void'(nen_model_fe_entry(fe_model, fed, 1, int'(signed'(s[3:0])), int'(signed'(s[7:4]))));
      while (nen_model_fe_pop(fe_model, index, sample, flags) != 0) begin
        nen_model_ring_write(ring_model, index, sample);
        model_block_flags.gap |= flags[0];
        model_block_flags.overflow |= flags[1];
        model_block_flags.blanked |= flags[2];
        if (index % 512 == 511) begin
          nen_model_ring_flags(ring_model, index / 512, int'(model_block_flags.gap), int'(model_block_flags.overflow),
                               0, int'(model_block_flags.blanked), 0);
          model_block_flags = '0;
        end
      end
      fed++;
    end
  endfunction

  // Runs the lane and loop models of every channel to sample t and hands each dump to the lock model.
  function automatic void run_models(longint t);
    dump_t d;
    loop_update_t u;
    int r;
    feed(t);
    foreach (chans[k]) begin
      forever begin
        r = nen_model_chan_run(chans[k].model, ring_model, t);
        check(r >= 0, $sformatf("channel %0d: model run failed", chans[k].channel));
        while (model_dump_pop(chans[k].model, d)) begin
          int flags = {d.flags.band_gen, 3'b0, d.flags.blanked, d.flags.overrun, d.flags.overflow, d.flags.gap,
                       d.flags.valid};
          check(model_loop_dump(loop_model, d, u) == 1, $sformatf("channel %0d: no model update", d.channel));
          void'(nen_model_chan_update(chans[k].model, int'(u.generation), int'(u.carr_correction),
                                      longint'(signed'(u.code_correction))));
          chans[k].dumps++;
          if (lock_top_dump(int'(d.channel), int'(d.generation), longint'(d.index), int'(d.code_epoch), flags,
                            int'(d.acc[TapPrompt].i), int'(d.acc[TapPrompt].q), int'(d.acc[TapNoise].i),
                            int'(d.acc[TapNoise].q)) != 0) begin
            logic [63:0] words[4];
            for (int w = 0; w < 4; w++) words[w] = 64'(lock_top_record_word(w));
            want_records.push_back(words);
          end
        end
        if (r != RunWait) break;
      end
    end
  endfunction

  // ==========================================================================
  // REGISTERS AGAINST THE MODEL
  // ==========================================================================
  int unsigned polls;
  int unsigned locked_windows;
  int unsigned losses;
  real worst_error[Signals];

  // C/N0 tolerance of a window of 2^k dumps at 1 ms: 1 dB at 4,096 dumps, growing as 1 / sqrt(2^k).
  function automatic real cn0_tolerance(int k);
    return 1.0 * $sqrt(4096.0 / real'(1 << k));
  endfunction

  task automatic compare_registers(string when);
    logic [31:0] data;
    logic [31:0] locked_map = '0;
    logic [31:0] loss_map = '0;
    for (int k = 0; k < Signals; k++) begin
      int c = chans[k].channel;
      rd(TrackBlock + TrackChanEstimate + 4 * c, data);
      check(data == 32'(lock_top_status(c, 0)), $sformatf(
            "%s: channel %0d estimate %h, model %h", when, c, data, lock_top_status(c, 0)));
      rd(TrackBlock + TrackChanStatus + 4 * c, data);
      check(data == 32'(lock_top_status(c, 1)), $sformatf(
            "%s: channel %0d status %h, model %h", when, c, data, lock_top_status(c, 1)));
      if (data[2] && data[15:8] != 8'(chans[k].windows)) begin
        real cn0 = real'(lock_top_status(c, 0) & 32'hffff) / 256.0;
        real error = (cn0 > SetCn0[k]) ? cn0 - SetCn0[k] : SetCn0[k] - cn0;
        chans[k].windows = int'(data[15:8]);
        if (!signal_gone) begin
          if (error > worst_error[k]) worst_error[k] = error;
          check(error <= cn0_tolerance(Window), $sformatf(
                "%s: channel %0d C/N0 %.2f dB-Hz against %.1f set", when, c, cn0, SetCn0[k]));
          if (data[0]) locked_windows++;
        end
        $display("[cycle %0d] %s: channel %0d window %0d C/N0 %.2f dB-Hz (set %.1f) PLI %0d locked %0d", cycle, when,
                 c, data[15:8], cn0, signal_gone ? 0.0 : SetCn0[k], $signed(lock_top_status(c, 0) >>> 16), data[0]);
      end
      locked_map[c] = lock_top_status(c, 2) != 0;
      loss_map[c] = lock_top_status(c, 3) != 0;
    end
    rd(TrackBlock + TrackLocked, data);
    check(data == locked_map, $sformatf("%s: locked map %h, model %h", when, data, locked_map));
    rd(TrackBlock + TrackLossStatus, data);
    check(data == loss_map, $sformatf("%s: loss status %h, model %h", when, data, loss_map));
    check(irq[IrqTrack] == (loss_map != 0), $sformatf("%s: tracking interrupt %0d with loss status %h", when,
                                                      irq[IrqTrack], loss_map));
    polls++;
  endtask

  // Every data-bit record in host memory equals the model's, and the extracted bits of the data
  // signal equal the generated bits up to the Costas sign.
  int unsigned records_read;
  int unsigned data_bits;
  int data_sign;

  task automatic read_bits_ring();
    logic [31:0] wr_ptr;
    logic [31:0] data;
    rd(ring_reg(3, 32'h14), wr_ptr);
    rd(ring_reg(3, 32'h1C), data);
    check(data == 0, $sformatf("bits ring dropped %0d records", data));
    for (longint offset = 64 * records_read; offset < longint'(wr_ptr); offset += 64) begin
      record_t r;
      logic [63:0] got[4];
      for (int beat = 0; beat < RecordBeats; beat++) r[beat] = u_mem.read_beat(BitsRingBase + offset + 16 * beat);
      for (int beat = 0; beat < 2; beat++) begin
        got[2*beat] = r[beat][63:0];
        got[2*beat+1] = r[beat][127:64];
      end
      check(r[2] == '0 && r[3] == '0, $sformatf("bits record %0d: beats 2 and 3 not zero", records_read));
      check(r[0][31:16] == 16'(records_read), $sformatf("bits record %0d has sequence %0d", records_read,
                                                        r[0][31:16]));
      check(records_read < want_records.size(), $sformatf("bits record %0d not in the model", records_read));
      got[0][31:16] = '0;
      for (int w = 0; w < 4; w++) begin
        check(got[w] == want_records[records_read][w], $sformatf(
              "bits record %0d word %0d: %h, model %h", records_read, w, got[w], want_records[records_read][w]));
      end
      if (long_run && int'(got[0][15:8]) == chans[DataSignal].channel) begin
        int count = int'(got[0][55:48]);
        for (int j = 0; j < count; j++) begin
          longint bit_edge = longint'(got[1]) + longint'(j) * BitPeriod * DumpSpacing;
          real chips = nen_gen_dpi_code_phase(u_rf0.generator, DataSignal, bit_edge + DumpSpacing / 2);
          int bit_index = int'($floor(chips / 1023.0)) / int'(BitPeriod);
          int sent = (DataBits[bit_index % DataBits.len()] == "1") ? 1 : 0;
          int sign = (int'(got[2][j]) == sent) ? 1 : -1;
          if (data_sign == 0) data_sign = sign;
          check(sign == data_sign, $sformatf("data bit %0d at %0d: extracted %0d, sent %0d", j, bit_edge, got[2][j],
                                             sent));
          data_bits++;
        end
      end
      records_read++;
    end
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  initial begin
    string args;
    logic [31:0] data;
    longint block;
    longint poll_at;
    fe_cfg_t fe_cfg;
    real fs = SampleRate * (1.0 + 100.0e-6);
    chandle quiet;

    #1ps rst_n = 1'b0;
    args = "--seed 61 --ppm 100";
    for (int k = 0; k < Signals; k++) begin
      args = {args, $sformatf(" --ca prn=%0d,cn0=%.1f,dopp=%.1f,code=%.1f", Prn[k], SetCn0[k], Doppler[k],
                              (long_run && k == DataSignal) ? DataCodeAtZero : CodeAtZero)};
      if (long_run && k == DataSignal) args = {args, ",bits=", DataBits};
    end
    check(u_rf0.use_generator(args) == 0, "band 0 generator");
    check(u_rf1.use_generator("--seed 62 --ppm -100") == 0, "band 1 generator");
    quiet = nen_gen_dpi_open("--seed 63 --ppm 100");
    check(quiet != null, "noise generator");

    fe_cfg = '0;
    fe_cfg.gain = 8'd32;
    fe_model = nen_model_fe_new();
    ring_model = nen_model_ring_new();
    model_fe_commit(fe_model, fe_cfg);
    loop_model = nen_model_loop_new();
    lock_top_reset();
    lock_top_cfg(PliThreshold, CnThreshold, 1, 1, 1, RecordBits);

    for (int k = 0; k < Signals; k++) begin
      chans[k].channel = k;
      chans[k].cfg = truth_cfg(u_rf0.generator, k, 0, fs, Doppler[k], 1575.42e6,
                               ca_code(PrnStages[k][0], PrnStages[k][1]), ModeScalar, 1, StartBlock);
      chans[k].coef = make_coef(1575.42e6, 1.0e-3);
      chans[k].model = nen_model_chan_new(k);
      check(model_chan_start(chans[k].model, chans[k].cfg) == 0, "model start");
      nen_model_chan_set_generation(chans[k].model, 1);
      model_loop_coef(loop_model, k, chans[k].coef);
      nen_model_loop_commit(loop_model, k, 1);
      lock_top_channel(k, BitPeriod, Window);
    end

    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);

    for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg);
    ring_setup(0, DumpRingBase, DumpRingLog2);
    ring_setup(3, BitsRingBase, BitsRingLog2);
    wr(TrackBlock + TrackLockThreshold, {16'(PliThreshold), 16'(CnThreshold)});
    wr(TrackBlock + TrackSyncCtrl, 32'h0001_0101);
    wr(TrackBlock + TrackRecordBits, RecordBits);
    wr(TrackBlock + TrackLossEnable, 32'h1F);
    foreach (chans[k]) begin
      wr(TrackBlock + TrackChanCfg + 4 * chans[k].channel, {20'b0, 4'(Window), 3'b0, 5'(BitPeriod)});
      rd(TrackBlock + TrackChanCfg + 4 * chans[k].channel, data);
      check(data == {20'b0, 4'(Window), 3'b0, 5'(BitPeriod)}, $sformatf("channel %0d lock settings read %h",
                                                                       chans[k].channel, data));
      write_coef(chans[k].channel, chans[k].coef);
      stage_channel(chans[k].cfg);
      commit_channel(chans[k].channel, CommitStart, 1);
    end

    fork
      u_rf0.release_reset();
      u_rf1.release_reset();
    join
    repeat (2000) @(posedge clk);
    rd(band_reg(0, RegFeDropped), data);
    fed = longint'(data);
    $display("[cycle %0d] bands running from band-0 index %0d", cycle, fed);

    // The registers are read 8,000 samples after each dump, when the lock unit has taken every dump
    // before and the next one is far off. The models run to the middle of that gap.
    poll_at = StartBlock * 512 + 600 + PollDelay;
    forever begin
      while (u_rf0.index < poll_at) @(posedge clk);
      published_block(0, block);
      run_models(poll_at - PollDelay / 2);
      compare_registers(signal_gone ? "without signal" : "with signal");
      read_bits_ring();

      // The signal leaves after the first window: the generator goes on with noise alone.
      if (!signal_gone && chans[Signals - 1].windows >= 1 && !long_run) begin
        u_rf0.generator = quiet;
        signal_gone = 1'b1;
        removed_at = u_rf0.index;
        $display("[cycle %0d] signal removed at band-0 index %0d", cycle, removed_at);
      end
      if (signal_gone && u_rf0.index >= removed_at + 2 * DumpSpacing - 1000) break;
      if (long_run && data_bits >= DataRecords * RecordBits) break;
      poll_at += DumpSpacing;
    end

    // RESULTS
    check(locked_windows > 0, "no window ended locked with the signal present");
    foreach (chans[k]) begin
      if (!long_run && lock_top_status(chans[k].channel, 3) != 0) losses++;
      check(chans[k].dumps >= 3, $sformatf("channel %0d: only %0d dumps", chans[k].channel, chans[k].dumps));
    end
    if (!long_run) begin
      check(losses > 0, "no channel lost lock after the signal was removed");
      rd(TrackBlock + TrackIntPending, data);
      check(data[1] == 1'b1, $sformatf("tracking pending %h, loss expected", data));
    end else begin
      check(data_bits >= DataRecords * RecordBits, $sformatf("%0d data bits extracted", data_bits));
    end
    rd(ring_reg(0, 32'h1C), data);
    check(data == 0, $sformatf("dump ring dropped %0d records", data));
    check(records_read == want_records.size(), $sformatf("%0d bits records in host memory, model %0d",
                                                         records_read, want_records.size()));
    foreach (chans[k]) begin
      $display("channel %0d at %.1f dB-Hz: %0d dumps, %0d windows, worst C/N0 error %.2f dB (tolerance %.1f dB)",
               chans[k].channel, SetCn0[k], chans[k].dumps, chans[k].windows, worst_error[k],
               cn0_tolerance(Window));
    end
    $display("%0d polls, %0d windows locked with signal, %0d losses, %0d bits records, %0d data bits", polls,
             locked_windows, losses, records_read, data_bits);
    $display("%0d checks, %0d cycles", checks, cycle);
    check(checks > 0, "no checks ran");
    $display("PASS");
    $finish;
  end

endmodule
