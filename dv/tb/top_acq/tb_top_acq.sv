module tb_top_acq;

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_model_acq_dpi::*;
  import nen_gen_dpi::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned Bands = 2;
  localparam real SampleRate = 48.0e6;
  localparam real PointRate = 2.048e6;
  localparam real ChipRate = 1.023e6;
  localparam real Doppler = 1500.0;
  localparam string Band0Args = "--seed 41 --ppm 100 --ca prn=5,cn0=48,dopp=1500,code=311.7";
  localparam string Band1Args = "--seed 42 --ppm -100";

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [31:0] ChanBlock = 32'h0001_0000;
  localparam logic [31:0] AcqBlock = 32'h0002_0000;
  localparam logic [31:0] RegFeDropped = 32'h28;
  localparam logic [31:0] RegBandStatus = 32'h44;
  localparam logic [31:0] RegBandPublishedLo = 32'h48;
  localparam logic [31:0] RegBandPublishedHi = 32'h4C;
  localparam logic [31:0] RegRingOverruns = 32'h50;

  // acquisition ring, ring 2 of nen_regs
  localparam logic [31:0] RegRingCtrl = 32'h300 + 32'h20 * 2;
  localparam logic [31:0] RegRingBaseLo = RegRingCtrl + 32'h04;
  localparam logic [31:0] RegRingBaseHi = RegRingCtrl + 32'h08;
  localparam logic [31:0] RegRingSize = RegRingCtrl + 32'h0C;
  localparam logic [31:0] RegRingWrPtr = RegRingCtrl + 32'h14;
  localparam logic [31:0] RegRingStatus = RegRingCtrl + 32'h18;
  localparam logic [31:0] RegRingDropped = RegRingCtrl + 32'h1C;
  localparam logic [63:0] AcqRingBase = 64'h0000_0040_0020_0000;
  localparam int unsigned AcqRingLog2 = 12;

  // offsets of the acquisition register header
  localparam logic [31:0] RegJobCtrl = 32'h000;
  localparam logic [31:0] RegJobBlockLo = 32'h004;
  localparam logic [31:0] RegJobBlockHi = 32'h008;
  localparam logic [31:0] RegMixStep = 32'h00C;
  localparam logic [31:0] RegResampleStep = 32'h010;
  localparam logic [31:0] RegCodeStep = 32'h014;
  localparam logic [31:0] RegDopplerStart = 32'h018;
  localparam logic [31:0] RegDopplerStep = 32'h01C;
  localparam logic [31:0] RegSearch = 32'h020;
  localparam logic [31:0] RegStartChip = 32'h024;
  localparam logic [31:0] RegCodeG1Taps = 32'h028;
  localparam logic [31:0] RegCodeG1Init = 32'h02C;
  localparam logic [31:0] RegCodeG2Taps = 32'h030;
  localparam logic [31:0] RegCodeG2Init = 32'h034;
  localparam logic [31:0] RegCodeLength = 32'h038;
  localparam logic [31:0] RegPush = 32'h040;
  localparam logic [31:0] RegStatus = 32'h044;
  localparam logic [31:0] RegJobsDone = 32'h048;
  localparam logic [31:0] RegIrqStatus = 32'h04C;
  localparam logic [31:0] RegIrqEnable = 32'h050;
  localparam logic [31:0] RegLastResult = 32'h054;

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
      .SEED(5)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (sample_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .PPM (-100.0),
      .SEED(6)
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
      .SEED(9)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  nen_axi_mem #(
      .SEED(10)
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

  // Only the acquisition interrupt is enabled.
  always @(posedge clk) begin
    if (rst_n && irq[3:0] != '0)
      $fatal(1, "[cycle %0d] interrupt lines %b raised", cycle, irq[3:0]);
    if (rst_n && irq[5]) $fatal(1, "[cycle %0d] tracking interrupt raised", cycle);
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
    return ChanBlock + 32'h100 * b + offset;
  endfunction

  // ==========================================================================
  // MODEL
  // ==========================================================================
  // The front-end model runs on the RF samples of band 0 from the first entry the hardware popped,
  // with the reset settings, and fills the acquisition model's ring store.
  chandle fe_model;
  longint fed;
  logic [3:0] block_flags;  // gap, overflow, blanked

  function automatic void feed(longint upto);
    longint index;
    byte unsigned sample;
    int flags;
    while (fed < upto) begin
      byte unsigned s = u_rf0.sample_at(fed);
      void'(nen_model_fe_entry(fe_model, fed, 1, int'(signed'(s[3:0])), int'(signed'(s[7:4]))));
      while (nen_model_fe_pop(
          fe_model, index, sample, flags
      ) != 0) begin
        nen_acq_dpi_ring_write(0, index, int'(sample));
        block_flags |= 4'(flags[2:0]);
        if (index % 512 == 511) begin
          nen_acq_dpi_ring_flags(0, index / 512, int'(block_flags[0]), int'(block_flags[1]), 0,
                                 int'(block_flags[2]), 0);
          block_flags = '0;
        end
      end
      fed++;
    end
  endfunction

  function automatic int unsigned cycles_per_point(real hz);
    return 32'(longint'(hz / PointRate * 4294967296.0 + 0.5));
  endfunction

  function automatic record_t model_record(int index);
    record_t r;
    for (int beat = 0; beat < RecordBeats; beat++) begin
      r[beat][63:0]   = nen_acq_dpi_record_word(index, beat, 0);
      r[beat][127:64] = nen_acq_dpi_record_word(index, beat, 1);
    end
    return r;
  endfunction

  // ==========================================================================
  // JOB
  // ==========================================================================
  task automatic push_job(acq_job_t j);
    wr(AcqBlock + RegJobCtrl, {
       4'(j.requant_shift),
       6'(j.noncoherent),
       6'(j.coherent),
       4'(j.log2_points),
       1'(j.half),
       2'(j.capture),
       1'(j.band),
       8'(j.tag)
       });
    wr(AcqBlock + RegJobBlockLo, j.block[31:0]);
    wr(AcqBlock + RegJobBlockHi, 32'(j.block[54:32]));
    wr(AcqBlock + RegMixStep, j.mix_step);
    wr(AcqBlock + RegResampleStep, j.resample_step);
    wr(AcqBlock + RegCodeStep, j.code_step);
    wr(AcqBlock + RegDopplerStart, j.doppler_start);
    wr(AcqBlock + RegDopplerStep, j.doppler_step);
    wr(AcqBlock + RegSearch, {16'(j.threshold), 9'b0, 7'(j.bin_count)});
    wr(AcqBlock + RegStartChip, 32'(16'(j.start_chip)));
    wr(AcqBlock + RegCodeG1Taps, {2'b0, 14'(j.g1_output), 2'b0, 14'(j.g1_feedback)});
    wr(AcqBlock + RegCodeG1Init, {16'(j.g1_restart), 2'b0, 14'(j.g1_init)});
    wr(AcqBlock + RegCodeG2Taps, {2'b0, 14'(j.g2_output), 2'b0, 14'(j.g2_feedback)});
    wr(AcqBlock + RegCodeG2Init, {16'(j.g2_restart), 2'b0, 14'(j.g2_init)});
    wr(AcqBlock + RegCodeLength, {1'(j.source), 3'b0, 12'(j.memory_base), 16'(j.length)});
    wr(AcqBlock + RegPush, 32'h0);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    acq_job_t job;
    code_cfg_t code;
    logic [31:0] data;
    longint first_index;
    longint start_block;
    longint published;
    longint start_cycle;
    int count;
    record_t got;
    record_t want;
    record_t mask;
    real code_phase;
    int lag_expected;
    int lag_error;
    int bin_expected;

    // an edge at time zero, so every asynchronous reset takes effect before the first clock
    #1ps rst_n = 1'b0;
    check(u_rf0.use_generator(Band0Args) == 0, "band 0 generator");
    check(u_rf1.use_generator(Band1Args) == 0, "band 1 generator");
    fe_model = nen_model_fe_new();
    begin
      automatic fe_cfg_t reset_cfg = '0;
      reset_cfg.gain = 8'd32;
      model_fe_commit(fe_model, reset_cfg);
    end
    nen_acq_dpi_ring_clear();
    nen_acq_dpi_reset();
    repeat (10) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (200) @(posedge clk);

    // acquisition ring and interrupt
    wr(RegRingBaseLo, AcqRingBase[31:0]);
    wr(RegRingBaseHi, AcqRingBase[63:32]);
    wr(RegRingSize, AcqRingLog2);
    wr(RegRingCtrl, 32'h1);
    rd(RegRingStatus, data);
    check(data[1:0] == 2'd1, $sformatf("acquisition ring status %h after enable", data));
    wr(AcqBlock + RegIrqEnable, 32'h3);

    fork
      u_rf0.release_reset();
      u_rf1.release_reset();
    join
    $display("[cycle %0d] bands running", cycle);
    repeat (2000) @(posedge clk);
    rd(band_reg(0, RegFeDropped), data);
    first_index = longint'(data);
    fed = first_index;
    rd(band_reg(0, RegBandStatus), data);
    check(data[15:8] == 8'd0, $sformatf("band 0 status %h: generation 0 expected", data));

    // One C/A job on band 0: N = 2,048 points per millisecond, one coherent block and two
    // non-coherent sums, five bins 500 Hz apart around the generated Doppler.
    start_block = first_index / 512 + 4;
    code = CodeCfgGpsCa;
    job = '{default: 0};
    job.tag = 8'h5A;
    job.band = 0;
    job.capture = 0;
    job.block = start_block;
    job.mix_step = 0;
    job.resample_step = 32'(longint'(PointRate / SampleRate * 4294967296.0 + 0.5));
    job.requant_shift = 4;
    job.log2_points = 11;
    job.half = 0;
    job.coherent = 1;
    job.noncoherent = 2;
    job.source = 0;
    job.g1_feedback = code.g1_feedback;
    job.g1_output = code.g1_output;
    job.g1_init = code.g1_init;
    job.g1_restart = code.g1_restart;
    job.g2_feedback = code.g2_feedback;
    job.g2_output = 14'h0101;  // PRN 5
    job.g2_init = code.g2_init;
    job.g2_restart = code.g2_restart;
    job.length = 1023;
    job.memory_base = 0;
    job.start_chip = 0;
    job.code_step = cycles_per_point(ChipRate);
    job.doppler_start = cycles_per_point(Doppler - 1000.0);
    job.doppler_step = cycles_per_point(500.0);
    job.bin_count = 5;
    job.threshold = 16'd1024;  // peak four times the mean cell
    bin_expected = 2;

    rd(band_reg(0, RegBandPublishedLo), data);
    check(longint'(data) < start_block, $sformatf(
          "block %0d already published before the push for block %0d", data, start_block));
    model_job(job);
    check(nen_acq_dpi_job_legal() != 0, "the model calls the job illegal");
    push_job(job);
    start_cycle = cycle;
    rd(AcqBlock + RegStatus, data);
    check(data[3] == 1'b1 && data[15:8] == 8'h5A, $sformatf(
          "acquisition status %h after the push", data));

    // wait for the result, then the records in host memory
    do begin
      repeat (2000) @(posedge clk);
      rd(AcqBlock + RegJobsDone, data);
    end while (data == 0);
    $display("[cycle %0d] job done after %0d cycles", cycle, cycle - start_cycle);
    check(data == 1, $sformatf("%0d jobs done", data));
    check(irq[4] == 1'b1, "no acquisition interrupt after the job");
    rd(AcqBlock + RegIrqStatus, data);
    check(data == 32'h1, $sformatf("acquisition interrupt status %h, job done only expected", data
          ));
    wr(AcqBlock + RegIrqStatus, 32'h1);
    repeat (4) @(posedge clk);
    check(irq[4] == 1'b0, "acquisition interrupt not cleared");
    rd(AcqBlock + RegStatus, data);
    check(data == 0, $sformatf("acquisition status %h after the job", data));

    begin
      automatic int polls = 0;
      do begin
        rd(RegRingWrPtr, data);
        polls++;
        check(polls < 1000, $sformatf("acquisition ring write pointer %h", data));
      end while (data < 32'd128);
    end
    check(data == 32'd128, $sformatf("acquisition ring holds %0d bytes, two records expected", data
          ));
    rd(RegRingDropped, data);
    check(data == 0, $sformatf("acquisition ring dropped %0d records", data));

    // model: the front end over every sample the ring has published
    rd(band_reg(0, RegBandPublishedLo), data);
    published = longint'(data);
    rd(band_reg(0, RegBandPublishedHi), data);
    published |= longint'(data) << 32;
    rd(band_reg(0, RegRingOverruns), data);
    check(data == 0, $sformatf("band 0: %0d ring overruns", data));
    feed((published + 1) * 512);
    count = nen_acq_dpi_expect(StatusDone, start_block);
    check(count == 2, $sformatf("model gives %0d records", count));
    check(nen_acq_dpi_result(ResultFftWraps) == 0 && nen_acq_dpi_result(ResultCoherentWraps
          ) == 0 && nen_acq_dpi_result(ResultPowerWraps) == 0, "the model's sums wrapped");

    for (int k = 0; k < count; k++) begin
      for (int beat = 0; beat < RecordBeats; beat++)
      got[beat] = u_mem.read_beat(AcqRingBase + 64 * k + 16 * beat);
      want = model_record(k);
      mask = '1;
      mask[0][31:16] = '0;  // sequence, checked below
      if (k == count - 1) mask[2][95:64] = '0;  // search cycles, not modelled
      check((got & mask) == (want & mask), $sformatf(
            "record %0d:\n  seen     %032h %032h %032h %032h\n  expected %032h %032h %032h %032h",
            k,
            got[0],
            got[1],
            got[2],
            got[3],
            want[0],
            want[1],
            want[2],
            want[3]
            ));
      check(got[0][31:16] == 16'(k), $sformatf("record %0d has sequence %0d", k, got[0][31:16]));
      if (k == count - 1) begin
        check(got[2][95:64] > 0, "no search cycles in the result");
        $display("search %0d cycles", got[2][95:64]);
      end
    end
    check(got[0][7:0] == 8'h05 && got[0][50:48] == 3'd0 && got[0][32] == 1'b1, $sformatf(
          "result header %h: a valid Done result expected", got[0]));
    check(got[0][127:64] == 64'(start_block * 512), $sformatf("result index %0d", got[0][127:64]));
    rd(AcqBlock + RegLastResult, data);
    check(data[11:0] == {1'b1, 3'd0, 8'h5A}, $sformatf("last result %h", data));

    // The peak must sit at the generated Doppler and code phase. The signal at point m of the
    // snapshot carries chip phase0 + (m + 1/2) step, since a point integrates the samples after
    // it, and the replica's chip t step meets it at lag n = -phase0 / step - 1/2.
    check(nen_acq_dpi_result(ResultDetected) != 0, "the model does not detect the signal");
    check(got[0][51] == 1'b1, "signal not detected");
    code_phase =
        nen_gen_dpi_code_phase(u_rf0.generator, 0, u_rf0.reset_buffer_base + start_block * 512);
    code_phase = code_phase - 1023.0 * $floor(code_phase / 1023.0);
    lag_expected = int'($floor((1023.0 - code_phase) * 2048.0 / 1023.0)) % 2048;
    lag_error = int'(got[1][50:38]) - lag_expected;
    if (lag_error > 1024) lag_error -= 2048;
    if (lag_error < -1024) lag_error += 2048;
    $display("peak at bin %0d lag %0d, generated code phase %.3f chips (lag %0d)", got[1][57:51],
             got[1][50:38], code_phase, lag_expected);
    check(int'(got[1][57:51]) == bin_expected, $sformatf(
          "peak in bin %0d, %0d expected", got[1][57:51], bin_expected));
    check(lag_error >= -2 && lag_error <= 2, $sformatf(
          "peak lag %0d, %0d expected", got[1][50:38], lag_expected));

    $display("%0d checks, %0d cycles", checks, cycle);
    check(checks > 0, "no checks ran");
    $display("PASS");
    $finish;
  end

endmodule
