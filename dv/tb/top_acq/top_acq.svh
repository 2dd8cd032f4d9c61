// One C/A acquisition job on band 0 through the top level, its records against the model and its
// peak against the generated Doppler and code phase.

  if (1) begin : g_acq
    import nen_model_acq_dpi::*;

    localparam real PointRate = 2.048e6;
    localparam real Doppler = 1500.0;
    localparam string Band0Args = "--seed 41 --ppm 100 --ca prn=5,cn0=48,dopp=1500,code=311.7";
    localparam string Band1Args = "--seed 42 --ppm -100";
    localparam int AcqRing = 2;
    localparam logic [63:0] AcqRingBase = RingBase[AcqRing];

    // Only the acquisition interrupt is enabled.
    always @(posedge clk) begin
      if (scenario == ScenarioAcq && rst_n && irq[3:0] != '0)
        $fatal(1, "[cycle %0d] interrupt lines %b raised", cycle, irq[3:0]);
      if (scenario == ScenarioAcq && rst_n && irq[5])
        $fatal(1, "[cycle %0d] tracking interrupt raised", cycle);
    end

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

    // ========================================================================
    // SEQUENCE
    // ========================================================================
    // The front-end model runs on the RF samples of band 0 from the first entry the hardware
    // popped, with the reset settings, and the acquisition model reads its ring.
    task automatic run_acq();
      acq_job_t job;
      code_cfg_t code;
      logic [31:0] data;
      longint start_block;
      longint pub;
      longint start_cycle;
      int count;
      record_t got;
      record_t want;
      record_t mask;
      real code_phase;
      int lag_expected;
      int lag_error;
      int bin_expected;

      watchdog_cycles = 3_000_000;

      // an edge at time zero, so every asynchronous reset takes effect before the first clock
      #1ps rst_n = 1'b0;
      u_rf0.set_ppm(100.0);
      u_rf1.set_ppm(-100.0);
      check(u_rf0.use_generator(Band0Args) == 0, "band 0 generator");
      check(u_rf1.use_generator(Band1Args) == 0, "band 1 generator");
      fe_cfg[0] = '0;
      fe_cfg[0].gain = 8'd32;
      fe_cfg[1] = fe_cfg[0];
      model_init();
      nen_acq_dpi_ring_clear();
      nen_acq_dpi_reset();
      repeat (10) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
      repeat (200) @(posedge clk);

      // acquisition ring and interrupt
      ring_setup(AcqRing, 12);
      wr(AcqBlock + RegAcqIrqEnable, 32'h3);

      bands_up();
      $display("[cycle %0d] bands running", cycle);
      rd(band_reg(0, RegBandStatus), data);
      check(data[15:8] == 8'd0, $sformatf("band 0 status %h: generation 0 expected", data));

      // One C/A job on band 0: N = 2,048 points per millisecond, one coherent block and two
      // non-coherent sums, five bins 500 Hz apart around the generated Doppler.
      start_block = first_index[0] / 512 + 4;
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
      rd(AcqBlock + RegAcqStatus, data);
      check(data[3] == 1'b1 && data[15:8] == 8'h5A, $sformatf(
            "acquisition status %h after the push", data));

      // wait for the result, then the records in host memory
      do begin
        repeat (2000) @(posedge clk);
        rd(AcqBlock + RegAcqJobsDone, data);
      end while (data == 0);
      $display("[cycle %0d] job done after %0d cycles", cycle, cycle - start_cycle);
      check(data == 1, $sformatf("%0d jobs done", data));
      check(irq[4] == 1'b1, "no acquisition interrupt after the job");
      rd(AcqBlock + RegAcqIrqStatus, data);
      check(data == 32'h1, $sformatf("acquisition interrupt status %h, job done only expected",
                                     data));
      wr(AcqBlock + RegAcqIrqStatus, 32'h1);
      repeat (4) @(posedge clk);
      check(irq[4] == 1'b0, "acquisition interrupt not cleared");
      rd(AcqBlock + RegAcqStatus, data);
      check(data == 0, $sformatf("acquisition status %h after the job", data));

      begin
        int polls = 0;
        do begin
          rd(ring_reg(AcqRing, RegRingWrPtr), data);
          polls++;
          check(polls < 1000, $sformatf("acquisition ring write pointer %h", data));
        end while (data < 32'd128);
      end
      check(data == 32'd128, $sformatf("acquisition ring holds %0d bytes, two records expected",
                                       data));
      rd(ring_reg(AcqRing, RegRingDropped), data);
      check(data == 0, $sformatf("acquisition ring dropped %0d records", data));

      // model: the front end over every sample the ring has published
      published(0, pub);
      rd(band_reg(0, RegRingOverruns), data);
      check(data == 0, $sformatf("band 0: %0d ring overruns", data));
      feed(0, (pub + 1) * 512);
      check(nen_acq_dpi_ring_copy(0, ring_model[0], first_index[0] / 512, pub) == 0,
            "front-end model ring no longer holds the published blocks");
      count = nen_acq_dpi_expect(StatusDone, start_block);
      check(count == 2, $sformatf("model gives %0d records", count));
      check(nen_acq_dpi_result(ResultFftWraps) == 0 &&
            nen_acq_dpi_result(ResultCoherentWraps) == 0 &&
            nen_acq_dpi_result(ResultPowerWraps) == 0, "the model's sums wrapped");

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
      check(got[0][127:64] == 64'(start_block * 512), $sformatf("result index %0d",
                                                                got[0][127:64]));
      rd(AcqBlock + RegAcqLastResult, data);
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
      $display("peak at bin %0d lag %0d, generated code phase %.3f chips (lag %0d)",
               got[1][57:51], got[1][50:38], code_phase, lag_expected);
      check(int'(got[1][57:51]) == bin_expected, $sformatf(
            "peak in bin %0d, %0d expected", got[1][57:51], bin_expected));
      check(lag_error >= -2 && lag_error <= 2, $sformatf(
            "peak lag %0d, %0d expected", got[1][50:38], lag_expected));
    endtask

    initial begin
      wait (scenario == ScenarioAcq);
      run_acq();
      finish_scenario();
    end
  end
