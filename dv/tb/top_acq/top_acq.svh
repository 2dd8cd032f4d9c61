// C/A acquisition jobs on band 0 through the top level, their records against the model and their
// peaks against the generated Doppler and code phase.

  if (1) begin : g_acq
    import nen_model_acq_dpi::*;

    localparam real PointRate = 2.048e6;
    localparam real Doppler = 1500.0;
    localparam real Ppm = 100.0;
    localparam real CarrierHz = 1575.42e6;
    localparam int Prn = 5;
    localparam string Band0Args = "--seed 41 --ppm 100 --ca prn=5,cn0=48,dopp=1500,code=311.7";
    localparam string Band1Args = "--seed 42 --ppm -100";
    localparam int AcqRing = 2;
    localparam int AcqRingLog2 = 12;
    localparam logic [63:0] AcqRingBase = RingBase[AcqRing];

    // target grid, and the bins of it that make test searches around the signal's bin 23
    localparam longint TargetCycles = 2_000_000;
    localparam int TargetBins = 41;
    localparam real TargetFirstHz = -10000.0;
    localparam real TargetStepHz = 500.0;
    localparam int SliceFirstBin = 20;
    localparam int SliceBins = 7;

    localparam int PollGap = 16;  // cycles between status reads at the end of the capture
    localparam longint CopyPeriod = 65_536;  // cycles between model ring copies
    localparam longint MeasureSlack = 1_000;  // status read, poll gap and record write beyond the search

    typedef struct {
      acq_job_t job;
      real      rate;      // points per second at the nominal sample rate
      real      first_hz;
      real      step_hz;
      longint   snapshot;  // first block of the snapshot searched
    } acq_case_t;

    // Only the acquisition interrupt is enabled.
    always @(posedge clk) begin
      if (scenario == ScenarioAcq && rst_n && irq[3:0] != '0)
        $fatal(1, "[cycle %0d] interrupt lines %b raised", cycle, irq[3:0]);
      if (scenario == ScenarioAcq && rst_n && irq[5])
        $fatal(1, "[cycle %0d] tracking interrupt raised", cycle);
    end

    // RECORD WRITES
    // The cycle of the first write address that covers each record of the acquisition ring
    longint record_written[longint];

    always @(posedge clk) begin
      if (scenario == ScenarioAcq && rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
        automatic longint first = longint'(axi_req.aw_addr) - longint'(AcqRingBase);
        automatic longint last = first + 16 * (longint'(axi_req.aw_len) + 1);
        if (first >= 0 && first < (longint'(1) << AcqRingLog2)) begin
          for (longint offset = (first + 63) / 64 * 64; offset < last; offset += 64)
          if (!record_written.exists(offset)) record_written[offset] = longint'(cycle);
        end
      end
    end

    // ========================================================================
    // JOBS
    // ========================================================================
    // Steps follow the band's sample clock, so the bins and the code step match the signal.
    function automatic int unsigned per_point(real hz, real rate);
      return 32'(longint'(hz / (rate * (1.0 + Ppm * 1.0e-6)) * 4294967296.0));
    endfunction

    function automatic real chips_per_point(real rate);
      return ChipRate * (1.0 + Doppler / CarrierHz) / (rate * (1.0 + Ppm * 1.0e-6));
    endfunction

    // A job on the PRN's code with bins spaced step_hz from first_hz
    function automatic acq_case_t ca_case(int tag, int capture, real rate, int log2_points,
                                          int coherent, int noncoherent, real first_hz, real step_hz,
                                          int bin_total, int start_chip);
      acq_case_t c;
      code_cfg_t code = ca_code(ca_taps(Prn));
      c.job = '{default: 0};
      c.job.tag = tag;
      c.job.band = 0;
      c.job.capture = capture;
      c.job.resample_step = 32'(longint'(rate / SampleRate * 4294967296.0 + 0.5));
      c.job.requant_shift = 4;
      c.job.log2_points = log2_points;
      c.job.coherent = coherent;
      c.job.noncoherent = noncoherent;
      c.job.source = 0;
      c.job.g1_feedback = code.g1_feedback;
      c.job.g1_output = code.g1_output;
      c.job.g1_init = code.g1_init;
      c.job.g1_restart = code.g1_restart;
      c.job.g2_feedback = code.g2_feedback;
      c.job.g2_output = code.g2_output;
      c.job.g2_init = code.g2_init;
      c.job.g2_restart = code.g2_restart;
      c.job.length = 1023;
      c.job.start_chip = start_chip;
      c.job.code_step = 32'(longint'(chips_per_point(rate) * 4294967296.0 + 0.5));
      c.job.doppler_start = per_point(first_hz, rate);
      c.job.doppler_step = per_point(step_hz, rate);
      c.job.bin_count = bin_total;
      c.job.threshold = 16'd896;  // 3.5, as in the decision trials
      c.rate = rate;
      c.first_hz = first_hz;
      c.step_hz = step_hz;
      return c;
    endfunction

    function automatic longint job_points(acq_job_t j);
      return longint'(j.coherent) * longint'(j.noncoherent) * (longint'(1) << j.log2_points);
    endfunction

    // generated code phase at the first sample of a block, within the period
    function automatic real code_phase_at(longint block);
      real chips = nen_gen_dpi_code_phase(u_rf0.generator, 0, u_rf0.reset_buffer_base + block * 512);
      return chips - 1023.0 * $floor(chips / 1023.0);
    endfunction

    // the first whole chip of the signal in a block, as a start chip
    function automatic int signal_chip(longint block);
      return (int'($floor(code_phase_at(block))) + 1) % 1023;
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
    // MODEL
    // ========================================================================
    longint copied;  // last block of band 0 in the acquisition model's store

    function automatic record_t model_record(int index);
      record_t r;
      for (int beat = 0; beat < RecordBeats; beat++) begin
        r[beat][63:0]   = nen_acq_dpi_record_word(index, beat, 0);
        r[beat][127:64] = nen_acq_dpi_record_word(index, beat, 1);
      end
      return r;
    endfunction

    // The front-end model runs on the RF samples of band 0 from the first entry the hardware
    // popped, with the reset settings. Its ring holds 1,024 blocks, fewer than a capture of ten
    // milliseconds spans, so the blocks are copied to the acquisition model as they are published.
    task automatic copy_published();
      longint pub;
      published(0, pub);
      feed(0, (pub + 1) * 512);
      if (pub > copied) begin
        check(nen_acq_dpi_ring_copy(0, ring_model[0], copied + 1, pub) == 0, $sformatf(
              "front-end model ring no longer holds blocks %0d to %0d", copied + 1, pub));
        copied = pub;
      end
    endtask

    // ========================================================================
    // CAPTURE END
    // ========================================================================
    // Status is read every PollGap cycles while the capture job waits or captures. The capture
    // ends after the issue cycle of the last read that still shows it and no later than the
    // first read that shows the search.
    task automatic watch_capture(logic [7:0] tag, output longint capturing_seen);
      logic [31:0] data;
      longint issued;
      longint next_copy = longint'(cycle) + CopyPeriod;
      bit captured = 1'b0;
      capturing_seen = -1;
      forever begin
        issued = longint'(cycle);
        rd(AcqBlock + RegAcqStatus, data);
        check(data[3] == 1'b1 && data[15:8] == tag, $sformatf(
              "acquisition status %h while job %h captures", data, tag));
        if (data[5:4] == 2'd3) break;
        check(data[5:4] == 2'd1 || data[5:4] == 2'd2, $sformatf(
              "acquisition status %h: phase %0d", data, data[5:4]));
        if (data[5:4] == 2'd2) begin
          captured = 1'b1;
          capturing_seen = issued;
        end
        if (longint'(cycle) >= next_copy) begin
          copy_published();
          next_copy = longint'(cycle) + CopyPeriod;
        end
        repeat (PollGap) @(posedge clk);
      end
      check(captured, $sformatf("job %h never seen capturing", tag));
    endtask

    // ========================================================================
    // SEQUENCE
    // ========================================================================
    task automatic run_acq();
      acq_case_t cases[$];
      bit target = $test$plusargs("acq_target");
      logic [31:0] data;
      longint start_block;
      longint capturing_seen;
      longint offset = 0;
      int first_bin;
      int bin_total;
      longint second_block;
      longint next_copy;
      int expected_records = 0;

      // an edge at time zero, so every asynchronous reset takes effect before the first clock
      #1ps rst_n = 1'b0;
      u_rf0.set_ppm(Ppm);
      u_rf1.set_ppm(-Ppm);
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
      ring_setup(AcqRing, AcqRingLog2);
      wr(AcqBlock + RegAcqIrqEnable, 32'h3);

      bands_up();
      $display("[cycle %0d] bands running", cycle);
      rd(band_reg(0, RegBandStatus), data);
      check(data[15:8] == 8'd0, $sformatf("band 0 status %h: generation 0 expected", data));

      // The first capture is the target job, N = 2,048 points per millisecond, one coherent block
      // and ten non-coherent sums over 41 bins 500 Hz apart from -10 kHz, or its slice of two sums
      // over the seven bins around the signal. A reuse job searches its snapshot at N = 1,024, half
      // a code period, so its start chip is put at the signal's and one block of each coherent pair
      // carries the code in step. The second capture, at 8,192 points per millisecond, is named
      // far enough ahead that both searches end first. It is searched at N = 4,096 with the start
      // chip at the signal's, and reused twice at N = 8,192 (one code period), with two coherent
      // blocks and start chip 700, then with two non-coherent sums.
      first_bin = target ? 0 : SliceFirstBin;
      bin_total = target ? TargetBins : SliceBins;
      start_block = first_index[0] / 512 + 4;
      cases.push_back(ca_case('h5A, 0, PointRate, 11, 1, target ? 10 : 2,
                              TargetFirstHz + first_bin * TargetStepHz, TargetStepHz, bin_total, 0));
      cases.push_back(ca_case('h61, 2, PointRate, 10, 2, 2, Doppler - 1000.0, 1000.0, 3,
                              signal_chip(start_block)));
      second_block = start_block + longint'($ceil(real'(job_points(cases[0].job)) *
                                                  SampleRate / PointRate / 512.0)) + 1;
      second_block += (longint'(bin_total) * job_points(cases[0].job) + 3 * 4096 +
                       2 * 12_000 + 4095) / 4096 + 8;
      cases.push_back(ca_case('h62, 0, 4.0 * PointRate, 12, 2, 2, Doppler - 1000.0, 1000.0, 3,
                              signal_chip(second_block)));
      cases[2].job.block = second_block;
      cases[2].job.requant_shift = 3;  // a quarter of the samples per point
      cases.push_back(ca_case('h63, 2, 4.0 * PointRate, 13, 2, 1, Doppler - 250.0, 250.0, 3, 700));
      cases.push_back(ca_case('h64, 2, 4.0 * PointRate, 13, 1, 2, Doppler, 500.0, 2, 0));
      cases[0].job.block = start_block;
      foreach (cases[k]) cases[k].snapshot = (k < 2) ? start_block : second_block;
      watchdog_cycles = target ? 8_000_000 : 3_000_000;

      rd(band_reg(0, RegBandPublishedLo), data);
      check(longint'(data) < start_block, $sformatf(
            "block %0d already published before the push for block %0d", data, start_block));
      foreach (cases[k]) begin
        model_job(cases[k].job);
        check(nen_acq_dpi_job_legal() != 0, $sformatf("the model calls job %h illegal",
                                                      cases[k].job.tag));
        push_job(cases[k].job);
      end
      rd(AcqBlock + RegAcqStatus, data);
      check(data[2:0] == 3'd4 && data[3] == 1'b1 && data[15:8] == 8'h5A, $sformatf(
            "acquisition status %h after the pushes: four queued behind job 5a expected", data));
      wr(AcqBlock + RegAcqPush, 32'h0, RespSlverr);
      rd(AcqBlock + RegAcqStatus, data);
      check(data[2:0] == 3'd4, $sformatf("acquisition status %h after a push into a full queue",
                                         data));

      copied = start_block - 1;
      watch_capture(8'h5A, capturing_seen);
      $display("[cycle %0d] capture of job 5a ended after cycle %0d", cycle, capturing_seen);

      // wait for every result, then the records in host memory
      next_copy = longint'(cycle) + CopyPeriod;
      do begin
        repeat (4000) @(posedge clk);
        if (longint'(cycle) >= next_copy) begin
          copy_published();
          next_copy = longint'(cycle) + CopyPeriod;
        end
        rd(AcqBlock + RegAcqJobsDone, data);
      end while (data < cases.size());
      $display("[cycle %0d] %0d jobs done", cycle, data);
      check(data == cases.size(), $sformatf("%0d jobs done", data));
      check(irq[4] == 1'b1, "no acquisition interrupt after the jobs");
      rd(AcqBlock + RegAcqIrqStatus, data);
      check(data == 32'h1, $sformatf("acquisition interrupt status %h, job done only expected",
                                     data));
      wr(AcqBlock + RegAcqIrqStatus, 32'h1);
      repeat (4) @(posedge clk);
      check(irq[4] == 1'b0, "acquisition interrupt not cleared");
      rd(AcqBlock + RegAcqStatus, data);
      check(data == 0, $sformatf("acquisition status %h after the jobs", data));
      rd(AcqBlock + RegAcqLastResult, data);
      check(data[11:0] == {1'b1, 3'd0, 8'h64}, $sformatf("last result %h", data));

      foreach (cases[k]) expected_records += (int'(cases[k].job.bin_count) + 5) / 6 + 1;
      begin
        int polls = 0;
        do begin
          rd(ring_reg(AcqRing, RegRingWrPtr), data);
          polls++;
          check(polls < 1000, $sformatf("acquisition ring write pointer %h", data));
        end while (data < 32'(64 * expected_records));
      end
      check(data == 32'(64 * expected_records), $sformatf(
            "acquisition ring holds %0d bytes, %0d records expected", data, expected_records));
      rd(ring_reg(AcqRing, RegRingDropped), data);
      check(data == 0, $sformatf("acquisition ring dropped %0d records", data));
      rd(band_reg(0, RegRingOverruns), data);
      check(data == 0, $sformatf("band 0: %0d ring overruns", data));
      copy_published();

      foreach (cases[k]) begin
        acq_job_t job = cases[k].job;
        int count;
        record_t got;
        record_t want;
        record_t mask;
        longint search;
        longint points = job_points(job);
        real phase0 = code_phase_at(cases[k].snapshot);
        real lag_real;
        int lag_expected;
        int lag_error;
        int bin_expected;
        int lags = 1 << job.log2_points;
        int period = int'(1023.0 / chips_per_point(cases[k].rate) + 0.5);  // code period in points
        int tolerance = int'(1.0 / chips_per_point(cases[k].rate) + 0.5);  // one chip

        if (period > lags) period = lags;
        model_job(job);
        count = nen_acq_dpi_expect(StatusDone, cases[k].snapshot);
        check(count == (int'(job.bin_count) + 5) / 6 + 1, $sformatf(
              "job %h: model gives %0d records", job.tag, count));
        check(nen_acq_dpi_result(ResultFftWraps) == 0 &&
              nen_acq_dpi_result(ResultCoherentWraps) == 0 &&
              nen_acq_dpi_result(ResultPowerWraps) == 0, $sformatf(
              "job %h: the model's sums wrapped", job.tag));

        for (int r = 0; r < count; r++) begin
          int index = int'(offset / 64);
          for (int beat = 0; beat < RecordBeats; beat++)
          got[beat] = u_mem.read_beat(AcqRingBase + offset + 16 * beat);
          want = model_record(r);
          mask = '1;
          mask[0][31:16] = '0;  // sequence, checked below
          if (r == count - 1) mask[2][95:64] = '0;  // search cycles, not modelled
          check((got & mask) == (want & mask), $sformatf(
                "job %h record %0d:\n  seen     %032h %032h %032h %032h\n  expected %032h %032h %032h %032h",
                job.tag,
                r,
                got[0],
                got[1],
                got[2],
                got[3],
                want[0],
                want[1],
                want[2],
                want[3]
                ));
          check(got[0][31:16] == 16'(index), $sformatf("record %0d has sequence %0d", index,
                                                       got[0][31:16]));
          if (r < count - 1) offset += 64;
        end

        // result header and search cycles
        check(got[0][7:0] == 8'h05 && got[0][15:8] == 8'(job.tag) && got[0][50:48] == 3'd0 &&
              got[0][32] == 1'b1 && got[0][54] == (job.capture == 0), $sformatf(
              "job %h result header %h: a valid Done result expected", job.tag, got[0]));
        check(got[0][127:64] == 64'(cases[k].snapshot * 512), $sformatf(
              "job %h result index %0d", job.tag, got[0][127:64]));
        search = longint'(got[2][95:64]);
        check(search >= job.bin_count * points, $sformatf(
              "job %h: %0d search cycles, below one cycle per point of %0d bins of %0d points",
              job.tag, search, job.bin_count, points));
        $display("job %h: N %0d, %0d x %0d blocks, %0d bins, %0d search cycles", job.tag, lags,
                 job.coherent, job.noncoherent, job.bin_count, search);
        if (k == 0) begin
          longint measured;
          check(record_written.exists(offset), $sformatf("job %h: result record write not seen",
                                                         job.tag));
          measured = record_written[offset] - capturing_seen;
          $display("acquisition %s: %0d bins, %0d search cycles in the result record, %0d from the last capturing status read to the record write, limit %0d",
                   target ? "target" : "slice", job.bin_count, search, measured, TargetCycles);
          check(search <= measured && measured - search <= MeasureSlack, $sformatf(
                "job %h: %0d search cycles in the record against %0d measured at the ports",
                job.tag, search, measured));
          if (target) begin
            check(search <= TargetCycles, $sformatf("target search %0d cycles over %0d", search,
                                                    TargetCycles));
            check(measured <= TargetCycles, $sformatf("target search measured at %0d cycles",
                                                      measured));
          end
        end
        offset += 64;

        // The peak must sit at the generated Doppler and code phase. The signal at point m of the
        // snapshot carries chip phase0 + (m + 1/2) step, since a point integrates the samples
        // after it, and the replica's chip start + p step meets it at lag (start - phase0) / step
        // - 1/2, taken modulo the code period where the replica holds several.
        check(nen_acq_dpi_result(ResultDetected) != 0, $sformatf(
              "job %h: the model does not detect the signal", job.tag));
        check(got[0][51] == 1'b1, $sformatf("job %h: signal not detected", job.tag));
        lag_real = real'(job.start_chip) - phase0;
        lag_real = lag_real - 1023.0 * $floor(lag_real / 1023.0);
        lag_expected = int'($floor(lag_real / chips_per_point(cases[k].rate) - 0.5)) % period;
        if (lag_expected < 0) lag_expected += period;
        lag_error = (int'(got[1][50:38]) - lag_expected) % period;
        if (lag_error > period / 2) lag_error -= period;
        if (lag_error < -period / 2) lag_error += period;
        bin_expected = int'((Doppler - cases[k].first_hz) / cases[k].step_hz);
        $display("job %h: peak at bin %0d lag %0d, generated code phase %.3f chips (bin %0d lag %0d)",
                 job.tag, got[1][57:51], got[1][50:38], phase0, bin_expected, lag_expected);
        check(int'(got[1][57:51]) == bin_expected, $sformatf(
              "job %h: peak in bin %0d, %0d expected", job.tag, got[1][57:51], bin_expected));
        check(lag_error >= -tolerance && lag_error <= tolerance, $sformatf(
              "job %h: peak lag %0d, %0d expected", job.tag, got[1][50:38], lag_expected));
      end
    endtask

    initial begin
      wait (scenario == ScenarioAcq);
      run_acq();
      finish_scenario();
    end
  end
