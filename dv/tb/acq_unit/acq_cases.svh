  // ==========================================================================
  // HELPERS
  // ==========================================================================

  function automatic int unsigned rate_step(real hz, real rate);
    real    v = hz / rate * 4294967296.0;
    longint s = longint'(v);  // nearest, ties away from zero
    return int'(s);
  endfunction

  function automatic int unsigned mix_step(real hz);
    return rate_step(hz, 48.0e6);
  endfunction

  task automatic read_status(output int queued, output bit running, output int phase, output int tag);
    logic [31:0] data;
    reg_read(RegStatus, data);
    queued  = int'(data[2:0]);
    running = data[3];
    phase   = int'(data[5:4]);
    tag     = int'(data[15:8]);
  endtask

  task automatic wait_phase(int phase, int queued = -1, longint limit = 4_000_000);
    int     q;
    bit     r;
    int     p;
    int     t;
    longint start = cycle;
    forever begin
      read_status(q, r, p, t);
      if (r && p == phase && (queued < 0 || q == queued)) break;
      if (cycle - start > limit) $fatal(1, "STATUS never showed phase %0d with %0d queued", phase, queued);
      repeat (20) @(posedge clk);
    end
  endtask


  // Counters and the latest result after the outstanding jobs are checked.
  task automatic check_summary_registers();
    logic [31:0] data;
    expect_t     e;
    reg_read(RegJobsDone, data);
    check(data == results_seen - results_at_reset,
          $sformatf("JOBS_DONE %0d, expected %0d", data, results_seen - results_at_reset));
    if (finished.size() == 0) return;
    e = finished[$];
    reg_read(RegLastResult, data);
    check(data[7:0] == e.job.tag[7:0] && int'(data[10:8]) == e.status && data[11] == e.detected,
          $sformatf("LAST_RESULT %h, expected tag %0d status %0d detected %0d", data, e.job.tag, e.status,
                    e.detected));
  endtask

  task automatic finish_jobs(longint limit = 20_000_000);
    wait_results(limit);
    check_summary_registers();
  endtask

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================

  task automatic case_registers();
    logic [15:0] offset[15] = '{RegJobCtrl, RegJobBlockLo, RegJobBlockHi, RegMixStep, RegResampleStep, RegCodeStep,
                                RegDopplerStart, RegDopplerStep, RegSearch, RegStartChip, RegCodeG1Taps,
                                RegCodeG1Init, RegCodeG2Taps, RegCodeG2Init, RegCodeLength};
    logic [31:0] mask[15] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h007F_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                              32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_007F, 32'h0000_FFFF,
                              32'h3FFF_3FFF, 32'hFFFF_3FFF, 32'h3FFF_3FFF, 32'hFFFF_3FFF, 32'h8FFF_FFFF};
    $display("case: register map");
    reg_check(RegStatus, 32'h0, 32'h0000_FF3F);
    reg_check(RegJobsDone, 32'h0);
    reg_check(RegIrqStatus, 32'h0, 32'h3);
    reg_check(RegIrqEnable, 32'h0, 32'h3);
    reg_check(RegLastResult, 32'h0, 32'hFFF);
    for (int k = 0; k < 15; k++) begin
      reg_check(offset[k], 32'h0, mask[k]);
      reg_write(offset[k], 32'hFFFF_FFFF);
      reg_check(offset[k], mask[k], mask[k]);
      reg_write(offset[k], 32'h5A5A_A5A5 ^ (32'h1111_1111 * k));
      reg_check(offset[k], 32'h5A5A_A5A5 ^ (32'h1111_1111 * k), mask[k]);
    end
    for (int k = 0; k < 15; k++) reg_write(offset[k], 32'h0);
    reg_write(RegIrqEnable, 32'h3);
    reg_check(RegIrqEnable, 32'h3, 32'h3);

    // SLVERR: read-only writes, write-only reads, unmapped offsets, an illegal push
    begin
      logic [31:0] data;
      reg_read(RegPush, data, RespSlverr);
      reg_write(RegStatus, 32'h0, RespSlverr);
      reg_write(RegJobsDone, 32'h0, RespSlverr);
      reg_write(RegLastResult, 32'h0, RespSlverr);
      reg_read(16'h03C, data, RespSlverr);
      reg_write(16'h03C, 32'h1, RespSlverr);
      reg_read(16'h058, data, RespSlverr);
      reg_write(16'h058, 32'h1, RespSlverr);
      reg_read(16'hFFFC, data, RespSlverr);
      reg_write(16'h0800, 32'h1, RespSlverr);
      reg_write(RegPush, 32'h1, RespSlverr);  // staged job is all zero, so illegal
    end
    reg_check(RegStatus, 32'h0, 32'h0000_FF3F);
    reg_check(RegJobsDone, 32'h0);
    check(!irq, "interrupt without a job");
  endtask

  // ==========================================================================
  // EVERY FFT SIZE
  // ==========================================================================

  task automatic case_fft_sizes();
    acq_job_t j;
    $display("case: every FFT size, coherent and non-coherent mixes, both bands, reuse");
    start_band(0, SourceGenerator,
               "--seed 21 --ca prn=3,cn0=50,dopp=1250,code=100.5 --ca prn=14,cn0=47,dopp=-3000,code=700.25", 4,
               600);
    start_band(1, SourceGenerator, "--seed 22 --if 250000 --ca prn=14,cn0=48,dopp=-2600,code=33.5", 2, 600);
    gap_every[1] = 97;
    blank_every[1] = 131;
    wait_published(0, 5);
    wait_published(1, 3);

    j = ca_job(1, 3, 10);
    j.coherent = 2;
    j.noncoherent = 3;
    j = with_doppler(j, 0.0, 500.0, 5);
    push_job(j);

    j = ca_job(2, 14, 12);
    j.band = 1;
    j.coherent = 3;
    j.noncoherent = 2;
    j.mix_step = mix_step(250000.0);
    j = with_doppler(j, -3500.0, 300.0, 4);
    push_job(j);

    j = ca_job(3, 14, 11);
    j.band = 1;
    j.capture = 2;
    j.noncoherent = 8;
    j.start_chip = 700;
    j = with_doppler(j, -2000.0, -250.0, 7);
    push_job(j);

    j = ca_job(4, 3, 13);
    j.coherent = 2;
    j.noncoherent = 2;
    j = with_doppler(j, 1000.0, 250.0, 3);
    push_job(j);

    finish_jobs();
    gap_every[1] = 0;
    blank_every[1] = 0;
    begin
      logic [31:0] data;
      reg_read(RegIrqStatus, data);
      check(data[0] && !data[1], $sformatf("IRQ_STATUS %h after four good jobs", data));
      check(irq, "job-done interrupt not raised");
      reg_write(RegIrqStatus, 32'h1);
      reg_check(RegIrqStatus, 32'h0, 32'h3);
      @(posedge clk);
      check(!irq, "interrupt still raised after the clear");
    end
  endtask

  // ==========================================================================
  // TARGET CASE
  // ==========================================================================

  // One C/A PRN, 41 bins, 2,048 points, ten 1 ms non-coherent sums, timed from the pop of the word holding the last
  // captured sample to the handover of the result record.
  task automatic case_target();
    acq_job_t j;
    expect_t  e;
    longint   last_index;
    longint   end_cycle = -1;
    longint   measured;
    $display("case: target search");
    start_band(0, SourceGenerator, "--seed 31 --ca prn=7,cn0=45,dopp=2200,code=321.7", 100, 600);
    wait_published(0, 101);
    j = ca_job(10, 7, 11);
    j.capture = 0;
    j.block = last_published[0] + 1;
    j.noncoherent = 10;
    j = with_doppler(j, -10000.0, 500.0, 41);
    ready_permille = 1000;
    pops[0].delete();
    push_job(j);
    finish_jobs();
    ready_permille = 700;

    e = finished[$];
    last_index = e.start_block * 512 + e.used_samples - 1;
    foreach (pops[0][k]) begin
      if (pops[0][k].block == last_index / 512 && pops[0][k].word == int'((last_index % 512) / 32)) begin
        end_cycle = pops[0][k].cycle;
        break;
      end
    end
    check(end_cycle >= 0, "the word holding the last captured sample was never popped");
    measured = e.result_cycle - end_cycle;
    $display("target search cycles: measured %0d, result record %0d, limit %0d", measured, e.search_cycles,
             TargetCycles);
    check(measured <= TargetCycles, "target search over 2,000,000 cycles");
    check(e.search_cycles <= TargetCycles, "record search cycles over 2,000,000");
    check(e.search_cycles >= measured - 64 && e.search_cycles <= measured + 64,
          "record search cycles differ from the measured figure by more than 64");
    check(e.detected && (e.best_bin == 24 || e.best_bin == 25),
          $sformatf("model: the 2,200 Hz signal found in bin %0d, detected %0d", e.best_bin, e.detected));
  endtask

  // ==========================================================================
  // FULL SCALE
  // ==========================================================================

  // Points of exactly (7, 7) times the replica, so every block correlates fully at lag 0 in bin 0: the largest
  // all-coherent job (4 x 8,192 points) and the largest non-coherent one.
  task automatic case_full_scale();
    acq_job_t j;
    longint   base_block;
    $display("case: full-scale 8,192-point jobs, all coherent and all non-coherent");
    j = ca_job(20, 9, 13);
    j.capture = 0;
    j.resample_step = 32'h8000_0000;
    j.requant_shift = 3;
    j.coherent = 4;
    j.noncoherent = 1;
    j = with_doppler(j, 0.0, 2000.0, 2);
    model_job(j);
    void'(nen_acq_dpi_replica_value(0));
    for (int p = 0; p < 8192; p++) pattern_value[p] = nen_acq_dpi_replica_value(p) > 0 ? 8'h77 : 8'h99;
    base_block = 300;
    pattern_base[0] = (base_block + 1) * 512;
    pattern_points[0] = 8192;
    start_band(0, SourcePattern, "", base_block, 600);
    wait_published(0, base_block);
    j.block = base_block + 1;
    push_job(j);

    j.tag = 21;
    j.capture = 2;
    j.coherent = 1;
    j.noncoherent = 4;
    push_job(j);
    finish_jobs();
    check(finished[$-1].best >= 64'd1 << 36 && finished[$-1].best_phase == 0 && finished[$-1].best_bin == 0,
          $sformatf("model: all-coherent peak %0d at lag %0d bin %0d", finished[$-1].best,
                    finished[$-1].best_phase, finished[$-1].best_bin));
    check(finished[$].best_phase == 0 && finished[$].best_bin == 0, "model: non-coherent full-scale peak");
  endtask

  // ==========================================================================
  // SECOND PEAK IN THE BEST BIN
  // ==========================================================================

  typedef struct {
    int lag;
    int amplitude;
    int every;  // 1 on every point, 2 on even points only (half the correlation)
  } code_copy_t;

  // Points repeating every period points, each the sum of copies of the replica delayed by their lags, on both
  // rails. At about one chip per point a copy delayed by L correlates at lag L alone.
  task automatic load_copies(acq_job_t j, code_copy_t copies[$], int period);
    acq_job_t full = j;
    int       replica[8192];
    full.half = 0;
    model_job(full);
    void'(nen_acq_dpi_replica_value(0));
    for (int p = 0; p < period; p++) replica[p] = nen_acq_dpi_replica_value(p);
    for (int p = 0; p < period; p++) begin
      int x = 0;
      foreach (copies[k]) begin
        if (copies[k].every == 2 && p % 2 != 0) continue;
        x += copies[k].amplitude * replica[((p-copies[k].lag)%period+period)%period];
      end
      if (x > 7) x = 7;
      if (x < -8) x = -8;
      pattern_value[p] = {x[3:0], x[3:0]};
    end
    pattern_points[0] = period;
  endtask

  function automatic int lag_distance(int a, int b, int points, bit half);
    int d = a > b ? a - b : b - a;
    if (!half && points - d < d) d = points - d;
    return d;
  endfunction

  // One job on its own pattern, or a reuse of the last snapshot, then checks that the model's second peak lies
  // where the case was built to put it, so that the bit-exact record comparison covers what the case names.
  task automatic second_peak_job(string name, acq_job_t j, code_copy_t copies[$], int period, int want_best,
                                 int want_second, int above_second);
    longint base_block;
    int     points = 1 << j.log2_points;
    int     lags = j.half != 0 ? points / 2 : points;
    int     best_bin;
    int     best_phase;
    int     second_phase;
    longint second;
    int     above = 0;
    if (j.capture == 0) begin
      load_copies(j, copies, period);
      base_block = longint'(1200 + 8 * j.tag);
      pattern_base[0] = (base_block + 1) * 512;
      start_band(0, SourcePattern, "", base_block, 600);
      wait_published(0, base_block);
      j.block = base_block + 1;
    end
    push_job(j);
    finish_jobs();
    best_bin = int'(nen_acq_dpi_result(ResultBestBin));
    best_phase = int'(nen_acq_dpi_result(ResultBestPhase));
    second_phase = int'(nen_acq_dpi_result(ResultSecondPhase));
    second = nen_acq_dpi_result(ResultSecond);
    for (int n = 0; n < lags; n++) begin
      if (n != best_phase && lag_distance(n, best_phase, points, j.half[0]) <= 2 &&
          nen_acq_dpi_table(best_bin, n) > second)
        above++;
    end
    $display("  %s: best lag %0d bin %0d, second %0d at lag %0d, %0d neighbours above it", name, best_phase,
             best_bin, second, second_phase, above);
    check(nen_acq_dpi_result(ResultSecondValid) == 1 && nen_acq_dpi_result(ResultSecondBin) == longint'(best_bin),
          $sformatf("model (%s): second peak not valid in the best bin", name));
    check(lag_distance(second_phase, best_phase, points, j.half[0]) > 2,
          $sformatf("model (%s): second peak inside the neighbourhood", name));
    if (want_best >= 0)
      check(best_phase == want_best, $sformatf("model (%s): best lag %0d, built for %0d", name, best_phase,
                                                want_best));
    if (want_second >= 0)
      check(second_phase == want_second, $sformatf("model (%s): second lag %0d, built for %0d", name,
                                                    second_phase, want_second));
    if (above_second >= 0)
      check(above == above_second, $sformatf("model (%s): %0d neighbours rank above the second, built for %0d",
                                             name, above, above_second));
  endtask

  // Ten jobs of 1,024 points at about one chip per point on three bins one cycle per block apart, so the signal
  // correlates in bin 0 only. The lags are those of the model's circular correlation.
  task automatic case_second_peak();
    acq_job_t   j;
    acq_job_t   base;
    code_copy_t none[$];
    $display("case: second peak in the best bin");
    base = ca_job(0, 3, 10);
    base.capture = 0;
    base.code_step = 32'hFFFF_FFFF;
    base.resample_step = 32'h8000_0000;
    base.requant_shift = 3;
    base.doppler_step = 32'h0040_0000;
    base.bin_count = 3;

    // far from the peak, in the best bin while other bins hold their own peaks
    j = base;
    j.tag = 90;
    second_peak_job("far", j, '{'{600, 3, 1}, '{200, 2, 1}}, 1024, 600, 200, -1);

    // a larger value two lags away is excluded, three lags away counts
    j.tag = 91;
    second_peak_job("edges", j, '{'{100, 3, 1}, '{102, 2, 1}, '{97, 1, 1}}, 1024, 100, 97, 1);

    // across the wrap in full mode from both ends
    j.tag = 92;
    second_peak_job("wrap from lag 1", j, '{'{1, 3, 1}, '{1023, 2, 1}, '{1022, 1, 1}}, 1024, 1, 1022, 1);
    j.tag = 93;
    j.capture = 2;
    j.half = 1;
    second_peak_job("same snapshot in half mode", j, none, 1024, 1, -1, -1);
    j = base;
    j.tag = 94;
    second_peak_job("wrap from lag 1022", j, '{'{1022, 3, 1}, '{0, 2, 1}, '{1, 1, 1}}, 1024, 1022, 1, 1);

    // half mode: lag 511 is two lags from lag 1 only if the distance wrapped on the valid lags
    j.tag = 95;
    j.half = 1;
    second_peak_job("half mode, no wrap", j, '{'{1, 3, 1}, '{511, 2, 1}, '{4, 1, 1}}, 1024, 1, 511, 0);

    // all four neighbours rank above the answer, which crosses the wrap
    j = base;
    j.tag = 96;
    second_peak_job("four neighbours above", j,
                    '{'{1, 2, 1}, '{1023, 1, 1}, '{0, 1, 1}, '{2, 1, 1}, '{3, 1, 1}, '{1022, 1, 2}}, 1024, 1,
                    1022, 4);

    // ties: points repeating every 256, so lags 2, 258, 514 and 770 hold one value; the lowest lags win
    j.tag = 97;
    second_peak_job("ties", j, '{'{2, 3, 1}}, 256, 2, 258, -1);
    check(nen_acq_dpi_table(0, 258) == nen_acq_dpi_result(ResultBest) &&
          nen_acq_dpi_table(0, 514) == nen_acq_dpi_table(0, 258) &&
          nen_acq_dpi_table(0, 770) == nen_acq_dpi_table(0, 258),
          "model (ties): the four copies differ");

    // every lag ties at zero: best lag 0, second lag 3 ahead of lag 1,021
    j.tag = 98;
    second_peak_job("zero snapshot", j, none, 1024, 0, 3, -1);
    j.tag = 99;
    j.capture = 2;
    j.half = 1;
    second_peak_job("zero snapshot in half mode", j, none, 1024, 0, 3, -1);
  endtask

  // ==========================================================================
  // WINDOWED L5-LENGTH MEMORY CODE
  // ==========================================================================

  // A 10,230-chip code at two points per chip searched in five half-block windows of 2,048 chips. At the first
  // captured sample the signal is at chip 5,000, so only the window from chip 6,144 holds it, at lag 2,288.
  task automatic case_windowed_l5();
    acq_job_t  j;
    string     path;
    string     args;
    longint    start_block = 40;
    real       rate = 20.46e6;
    real       code;
    int        base = 200;
    $display("case: windowed 10,230-chip memory code in half mode");
    for (int w = 0; w < 160; w++) begin
      logic [63:0] value = {next_random(), next_random()};
      u_code.load(base + w, value);
      nen_acq_dpi_code_ram_write(base + w, longint'(value));
    end
    path = nen_acq_dpi_chips_file(base, 10230);
    check(path != "", "chip table file");
    code = 5000.0 - 10.23e6 * real'(start_block * 512) / 48.0e6;
    while (code < 0) code += 10230.0;
    args = $sformatf("--seed 41 --mem file=%s,chiprate=10.23e6,carrier=1176.45e6,cn0=56,dopp=-800,code=%.6f", path,
                     code);
    start_band(1, SourceGenerator, args, start_block - 2, 600);
    wait_published(1, start_block - 1);
    nen_acq_dpi_remove_file(path);

    for (int k = 0; k < 5; k++) begin
      j = '{default: 0};
      j.tag = 30 + k;
      j.band = 1;
      j.capture = (k == 0) ? 0 : 2;
      j.block = start_block;
      j.resample_step = rate_step(rate, 48.0e6);
      j.requant_shift = 2;
      j.log2_points = 13;
      j.half = 1;
      j.coherent = 1;
      j.noncoherent = 1;
      j.source = 1;
      j.length = 10230;
      j.memory_base = base;
      j.start_chip = 2048 * k;
      j.code_step = 32'h8000_0000;
      j.doppler_start = rate_step(-1500.0, rate);
      j.doppler_step = rate_step(500.0, rate);
      j.bin_count = 5;
      j.threshold = 4096;
      push_job(j);
    end
    finish_jobs();
    for (int k = 0; k < 5; k++) begin
      expect_t e = finished[finished.size()-5+k];
      if (k == 3)
        check(e.detected && e.best_phase >= 2284 && e.best_phase <= 2290,
              $sformatf("model: window from chip 6,144 found lag %0d, detected %0d", e.best_phase, e.detected));
      else check(!e.detected, $sformatf("model: empty window from chip %0d detected", 2048 * k));
    end
  endtask

  // ==========================================================================
  // TWO CAPTURES OF ONE BLOCK
  // ==========================================================================

  task automatic case_late();
    acq_job_t j;
    longint   block;
    $display("case: two captures queued on one block, the second late");
    start_band(0, SourceGenerator, "--seed 51 --ca prn=11,cn0=47,dopp=-500,code=12", 500, 600);
    wait_published(0, 501);
    block = last_published[0] + 1;
    j = ca_job(40, 11, 10);
    j.capture = 0;
    j.block = block;
    j.noncoherent = 2;
    j = with_doppler(j, -2000.0, 500.0, 9);
    push_job(j);
    j.tag = 41;
    push_job(j, StatusLate, 1'b1, block);
    finish_jobs();
    begin
      logic [31:0] data;
      reg_read(RegIrqStatus, data);
      check(data[1], "late job did not raise the job-error interrupt");
      reg_write(RegIrqStatus, 32'h3);
    end
  endtask

  // ==========================================================================
  // BAND RESET
  // ==========================================================================

  task automatic case_band_reset();
    acq_job_t j;
    longint   block;
    $display("case: band reset during a waiting and during a running capture");
    start_band(0, SourceGenerator, "--seed 61 --ca prn=20,cn0=46,dopp=700,code=500", 700, 600);
    start_band(1, SourceGenerator, "--seed 62 --ca prn=21,cn0=46,dopp=-900,code=40", 100, 600);
    wait_published(0, 701);
    wait_published(1, 101);

    // waiting: the named block is never published
    publishing[0] = 1'b0;
    @(posedge clk);
    block = last_published[0] + 6;
    j = ca_job(50, 20, 10);
    j.capture = 0;
    j.block = block;
    j = with_doppler(j, 0.0, 500.0, 3);
    push_job(j, StatusBandReset, 1'b1, block);
    j.tag = 51;
    j.capture = 1;
    push_job(j, StatusBandReset, 1'b1, 0);
    j = ca_job(52, 21, 10);
    j.band = 1;
    j = with_doppler(j, -1500.0, 500.0, 3);
    push_job(j);
    j.tag = 53;
    j.capture = 2;
    push_job(j);
    wait_phase(1, 3);
    band_reset_pulse(0);
    finish_jobs();

    // running: blocks arrive slowly, so the capture is still reading when the band resets
    start_band(0, SourceGenerator, "--seed 63 --ca prn=20,cn0=46,dopp=700,code=500", 0, 4096);
    j = ca_job(54, 20, 11);
    j.capture = 0;
    j.block = 2;
    j.noncoherent = 4;
    j = with_doppler(j, 0.0, 500.0, 3);
    push_job(j, StatusBandReset, 1'b1, 2);
    pending[$].drop_snapshot = 1'b1;
    j.tag = 55;
    j.capture = 2;
    j.noncoherent = 1;
    push_job(j, StatusNoSnapshot, 1'b1, 0);
    j = ca_job(56, 21, 10);
    j.band = 1;
    j = with_doppler(j, -1500.0, 500.0, 3);
    push_job(j);
    wait_phase(2);
    repeat (30000) @(posedge clk);
    band_reset_pulse(0);
    finish_jobs();
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // ==========================================================================
  // FULL QUEUE
  // ==========================================================================

  task automatic case_queue_full();
    acq_job_t j;
    longint   block;
    int       q;
    bit       r;
    int       p;
    int       t;
    $display("case: full job queue and illegal jobs");
    start_band(0, SourceGenerator, "--seed 71 --ca prn=2,cn0=46,dopp=0,code=0", 10, 600);
    wait_published(0, 11);
    publishing[0] = 1'b0;
    @(posedge clk);
    block = last_published[0] + 50;
    j = ca_job(60, 2, 10);
    j.capture = 0;
    j.block = block;
    push_job(j, StatusBandReset, 1'b1, block);
    wait_phase(1, 0);

    // illegal jobs change nothing
    j.tag = 99;
    j.coherent = 33;
    stage_job(j);
    reg_write(RegPush, 32'h1, RespSlverr);
    j.coherent = 2;
    j.noncoherent = 3;
    j.log2_points = 13;
    j.code_step = ca_job(0, 2, 13).code_step;
    stage_job(j);
    reg_write(RegPush, 32'h1, RespSlverr);
    j = ca_job(98, 2, 10);
    j.start_chip = 1023;
    stage_job(j);
    reg_write(RegPush, 32'h1, RespSlverr);
    read_status(q, r, p, t);
    check(q == 0 && r && p == 1 && t == 60, $sformatf("STATUS queued %0d running %0d phase %0d tag %0d", q, r, p, t));

    for (int k = 0; k < CFG.acq_queue_depth; k++) begin
      j = ca_job(61 + k, 2, 10);
      push_job(j, StatusBandReset, 1'b1, 0);
    end
    read_status(q, r, p, t);
    check(q == int'(CFG.acq_queue_depth), $sformatf("STATUS shows %0d queued", q));
    j = ca_job(70, 2, 10);
    stage_job(j);
    reg_write(RegPush, 32'h1, RespSlverr);
    read_status(q, r, p, t);
    check(q == int'(CFG.acq_queue_depth) && t == 60, "a push into the full queue changed it");
    band_reset_pulse(0);
    finish_jobs();
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // ==========================================================================
  // REPLICA SPAN
  // ==========================================================================

  // the span rule, computed here apart from the unit and the model
  function automatic bit span_legal(acq_job_t j);
    longint lags = longint'(1) << (j.log2_points - j.half);
    return (lags - 1) * longint'(j.code_step) < (longint'(j.length) << 32);
  endfunction

  // largest step whose valid points stay within one period
  function automatic int unsigned span_step_limit(acq_job_t j);
    longint lags = longint'(1) << (j.log2_points - j.half);
    return int'(((longint'(j.length) << 32) - 1) / (lags - 1));
  endfunction

  function automatic longint last_chip(acq_job_t j);
    longint lags = longint'(1) << (j.log2_points - j.half);
    return ((lags - 1) * longint'(j.code_step)) >> 32;
  endfunction

  // The job is staged with a step on the other side of the limit, and its own step is written just before the
  // push, so a check that trailed the staging registers would answer the push wrongly.
  task automatic span_push(string name, acq_job_t j, bit built_legal, int unsigned other_step);
    acq_job_t staged = j;
    bit       legal = span_legal(j);
    string    outcome = legal ? "accepted" : "refused";
    int       q;
    bit       r;
    int       p;
    int       t;
    check(legal == built_legal, $sformatf("%s: %s by the span rule, built for the other outcome", name, outcome));
    model_job(j);
    check(nen_acq_dpi_job_legal() == int'(legal), $sformatf("model: %s not %s", name, outcome));
    staged.code_step = other_step;
    stage_job(staged);
    if (legal) expect_job(j, StatusDone, 1'b0, 0);
    u_host.delay_max = 0;
    reg_write(RegCodeStep, j.code_step);
    reg_write(RegPush, 32'h1, legal ? RespOkay : RespSlverr);
    u_host.delay_max = 3;
    if (!legal) begin
      read_status(q, r, p, t);
      check(q == 0 && !r, $sformatf("%s: STATUS queued %0d running %0d after the refused push", name, q, r));
    end
    $display("  %s: last chip %0d, length %0d, %s", name, last_chip(j), j.length, outcome);
  endtask

  // A code at half a block per period repeats within a full-mode block and is refused, and fits in half mode. Then
  // the largest legal step and the next one in both modes, the accepted jobs reusing the half-mode capture.
  task automatic case_replica_span();
    int          log2_n = Small ? 10 : 12;
    acq_job_t    ca;
    acq_job_t    j;
    int unsigned full_limit;
    int unsigned half_limit;
    $display("case: replica span of one code period");
    start_band(0, SourceGenerator, "--seed 91 --ca prn=17,cn0=50,dopp=-1500,code=600.5", 1400, 600);
    wait_published(0, 1401);

    ca = with_doppler(ca_job(100, 17, log2_n - 1), -2000.0, 500.0, 3);
    ca.log2_points = log2_n;

    // A 32-bit step cannot put 1,023 chips in 512 points, so at 1,024 points the C/A generator is cut to 255 chips.
    if (Small) begin
      ca.length = 255;
      ca.code_step = 255 << 23;
    end
    j = ca;
    full_limit = span_step_limit(j);
    j.code_step = full_limit;
    check(last_chip(j) == longint'(j.length) - 1, "the largest full-mode step does not end on the last chip");
    j.half = 1;
    half_limit = span_step_limit(j);
    j.code_step = half_limit;
    check(last_chip(j) == longint'(j.length) - 1, "the largest half-mode step does not end on the last chip");
    check(full_limit < ca.code_step && ca.code_step <= half_limit,
          "a code at half a block per period is not between the two limits");

    // refused while the unit is idle
    span_push("half a block per period, full mode", ca, 1'b0, full_limit);
    if (!Small) begin
      j = with_doppler(ca_job(101, 17, 11), -2000.0, 500.0, 3);
      j.log2_points = 13;
      span_push("C/A, 8,192 points, full mode", j, 1'b0, span_step_limit(j));
    end
    j = ca;
    j.tag = 102;
    j.capture = 2;
    j.code_step = full_limit + 1;
    span_push("next step, full mode", j, 1'b0, full_limit);
    j.tag = 103;
    j.half = 1;
    j.code_step = half_limit + 1;
    span_push("next step, half mode", j, 1'b0, half_limit);

    // accepted, searched on one capture
    j = ca;
    j.tag = 104;
    j.capture = 1;
    j.half = 1;
    span_push("half a block per period, half mode", j, 1'b1, half_limit + 1);
    j.tag = 105;
    j.capture = 2;
    j.code_step = half_limit;
    span_push("largest step, half mode", j, 1'b1, half_limit + 1);
    j.tag = 106;
    j.half = 0;
    j.code_step = full_limit;
    span_push("largest step, full mode", j, 1'b1, full_limit + 1);
    finish_jobs();
    publishing[0] = 1'b0;
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // ==========================================================================
  // CORE RESET IN MID-JOB
  // ==========================================================================

  task automatic case_reset_mid_job();
    acq_job_t    j;
    logic [31:0] data;
    $display("case: core reset in mid-job, access in the first cycle after it");
    start_band(0, SourceGenerator, "--seed 81 --ca prn=4,cn0=47,dopp=-1200,code=200", 900, 600);
    wait_published(0, 901);
    j = ca_job(80, 4, 11);
    j.noncoherent = 3;
    j = with_doppler(j, -3000.0, 500.0, 13);
    push_job(j);
    wait_phase(3);
    repeat (5000) @(posedge clk);

    @(posedge clk);
    #(100ps);
    core_reset();
    repeat (8) @(posedge clk);
    #(100ps);
    rst_n = 1'b1;
    u_host.delay_max = 0;
    reg_check(RegStatus, 32'h0, 32'h0000_FF3F);
    u_host.delay_max = 3;
    check(first_request_at == released_at,
          $sformatf("first read after the reset in cycle %0d, reset left in %0d", first_request_at, released_at));
    reg_check(RegJobsDone, 32'h0);
    reg_check(RegIrqStatus, 32'h0, 32'h3);
    repeat (2000) @(posedge clk);
    check(got.size() == 0, "record after the reset from the job it ended");

    // no snapshot survives the reset, and the unit works again
    j = ca_job(81, 4, 11);
    j.capture = 2;
    push_job(j, StatusNoSnapshot);
    j = ca_job(82, 4, 11);
    j.noncoherent = 2;
    j = with_doppler(j, -2000.0, 500.0, 5);
    push_job(j);
    finish_jobs();
  endtask

  // ==========================================================================
  // REDUCED CONFIGURATION
  // ==========================================================================

  // A job the model refuses at the configuration's limits but accepts at the default ones gets SLVERR and leaves
  // the queue as it was.
  task automatic refused_push(string name, acq_job_t j);
    int q;
    bit r;
    int p;
    int t;
    model_job(j);
    check(nen_acq_dpi_job_legal() == 0, $sformatf("model: %s accepted at %0d points", name, CFG.fft_max_points));
    nen_acq_dpi_limits(int'(NEN_CFG_DEFAULT.fft_max_points), int'(NEN_CFG_DEFAULT.snapshot_samples));
    check(nen_acq_dpi_job_legal() == 1, $sformatf("model: %s refused at the default limits", name));
    nen_acq_dpi_limits(int'(CFG.fft_max_points), int'(CFG.snapshot_samples));
    stage_job(j);
    reg_write(RegPush, 32'h1, RespSlverr);
    read_status(q, r, p, t);
    check(q == 0 && !r, $sformatf("%s: STATUS queued %0d running %0d after the refused push", name, q, r));
  endtask

  task automatic case_small_refusals();
    acq_job_t j;
    $display("case: jobs above the transform size or the snapshot of the configuration");
    refused_push("a 2,048-point job", ca_job(40, 3, 11));
    refused_push("a 4,096-point job", ca_job(41, 3, 12));
    refused_push("an 8,192-point job", ca_job(42, 3, 13));
    j = ca_job(43, 3, 10);
    j.coherent = 4;
    j.noncoherent = 2;
    refused_push("8,192 snapshot points", j);
    reg_check(RegJobsDone, 32'h0);
  endtask

  // Capture jobs on both bands up to the whole snapshot, then reuse jobs, one of them longer than the snapshot left.
  task automatic case_small_sizes();
    acq_job_t j;
    $display("case: 1,024-point jobs, coherent and non-coherent mixes, both bands, reuse");
    start_band(0, SourceGenerator,
               "--seed 21 --ca prn=3,cn0=50,dopp=1250,code=100.5 --ca prn=14,cn0=47,dopp=-3000,code=700.25", 4,
               600);
    start_band(1, SourceGenerator, "--seed 22 --if 250000 --ca prn=14,cn0=48,dopp=-2600,code=33.5", 2, 600);
    wait_published(0, 5);
    wait_published(1, 3);

    j = ca_job(1, 3, 10);
    j.coherent = 2;
    j.noncoherent = 2;
    j = with_doppler(j, 0.0, 500.0, 5);
    push_job(j);

    j = ca_job(2, 14, 10);
    j.band = 1;
    j.noncoherent = 3;
    j.mix_step = mix_step(250000.0);
    j = with_doppler(j, -3500.0, 300.0, 4);
    push_job(j);

    j = ca_job(3, 14, 10);
    j.band = 1;
    j.capture = 2;
    j.half = 1;
    j.coherent = 3;
    j.start_chip = 700;
    j = with_doppler(j, -2000.0, -250.0, 7);
    push_job(j);

    j = ca_job(4, 3, 10);
    j.capture = 2;
    j.coherent = 2;
    j.noncoherent = 2;
    push_job(j, StatusNoSnapshot);
    finish_jobs();
    publishing[0] = 1'b0;
    publishing[1] = 1'b0;
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // Points of exactly (7, 7) times the replica at one chip per point: the whole snapshot summed coherently, then
  // non-coherently.
  task automatic case_small_full_scale();
    acq_job_t j;
    longint   base_block;
    $display("case: full-scale 1,024-point jobs, all coherent and all non-coherent");
    j = ca_job(30, 9, 10);
    j.capture = 0;
    j.code_step = 32'hFFFF_FFFF;
    j.resample_step = 32'h8000_0000;
    j.requant_shift = 3;
    j.coherent = 4;
    j.noncoherent = 1;
    j = with_doppler(j, 0.0, 2000.0, 2);
    model_job(j);
    void'(nen_acq_dpi_replica_value(0));
    for (int p = 0; p < 1024; p++) pattern_value[p] = nen_acq_dpi_replica_value(p) > 0 ? 8'h77 : 8'h99;
    base_block = 300;
    pattern_base[0] = (base_block + 1) * 512;
    pattern_points[0] = 1024;
    start_band(0, SourcePattern, "", base_block, 600);
    wait_published(0, base_block);
    j.block = base_block + 1;
    push_job(j);

    j.tag = 31;
    j.capture = 2;
    j.coherent = 1;
    j.noncoherent = 4;
    push_job(j);
    finish_jobs();
    check(finished[$-1].best_phase == 0 && finished[$-1].best_bin == 0,
          $sformatf("model: all-coherent peak at lag %0d bin %0d", finished[$-1].best_phase,
                    finished[$-1].best_bin));
    check(finished[$].best_phase == 0 && finished[$].best_bin == 0, "model: non-coherent full-scale peak");
    check(finished[$-1].best > 2 * finished[$].best, "model: the coherent peak is not above the non-coherent one");
  endtask

  // ==========================================================================
  // SEEDED TRIALS
  // ==========================================================================

  // Trial t draws its PRN, C/N0, Doppler and code phase from seed 1000 + t. Each job is checked bit-exact against the
  // model like any other, and its snapshot and outcome are written for the float search. The IF is made at
  // 4.096 MS/s, two ring samples per point, so that the capture takes a tenth of the search time.
  task automatic run_trials(int count);
    int    first = 0;
    string dir = "";
    real   cn0_low = 28.0;
    real   cn0_high = 44.0;
    int    threshold = 896;
    int    log_file;
    void'($value$plusargs("trial_first=%d", first));
    void'($value$plusargs("trial_dir=%s", dir));
    void'($value$plusargs("cn0_low=%f", cn0_low));
    void'($value$plusargs("cn0_high=%f", cn0_high));
    void'($value$plusargs("threshold=%d", threshold));
    check(dir != "", "trials need +trial_dir");
    log_file = $fopen($sformatf("%s/trials_%04d.txt", dir, first), "w");
    check(log_file != 0, "trial log");
    for (int t = first; t < first + count; t++) begin
      acq_job_t j;
      expect_t  e;
      string    args;
      int       prn;
      real      cn0;
      real      dopp;
      real      code;
      rand_state = 32'h9e37_79b9 ^ (t * 32'h0101_0101 + 1000);
      void'(next_random());
      prn  = 1 + int'(next_random() % 32);
      cn0  = cn0_low + (cn0_high - cn0_low) * real'(next_random() % 10000) / 10000.0;
      dopp = -9000.0 + 18000.0 * real'(next_random() % 10000) / 10000.0;
      code = 1023.0 * real'(next_random() % 100000) / 100000.0;
      args = $sformatf("--seed %0d --rate 4.096e6 --ca prn=%0d,cn0=%.3f,dopp=%.1f,code=%.4f", 1000 + t, prn, cn0,
                       dopp, code);
      start_band(0, SourceGenerator, args, 10, 600);
      wait_published(0, 10);
      j = ca_job(t % 256, prn, 11);
      j.capture = 0;
      j.block = 11;
      j.resample_step = 32'h8000_0000;
      j.requant_shift = 2;
      j.noncoherent = 10;
      j.threshold = threshold;
      j = with_doppler(j, -10000.0, 500.0, 41);
      push_job(j);
      finish_jobs();
      e = finished[$];
      check(nen_acq_dpi_snapshot_save($sformatf("%s/trial_%04d.bin", dir, t)) == 0, "snapshot file");
      $fdisplay(log_file, "trial=%0d prn=%0d cn0=%.3f dopp=%.1f code=%.4f detected=%0d best=%0d noise=%0d bin=%0d lag=%0d",
                t, prn, cn0, dopp, code, e.detected, e.best, e.noise, e.best_bin, e.best_phase);
      $fdisplay(log_file, "job tag=%0d log2_points=%0d coherent=%0d noncoherent=%0d half=%0d start_chip=%0d code_step=%0d doppler_start=%0d doppler_step=%0d bins=%0d threshold=%0d g2_output=%0d",
                j.tag, j.log2_points, j.coherent, j.noncoherent, j.half, j.start_chip, j.code_step,
                j.doppler_start, j.doppler_step, j.bin_count, j.threshold, j.g2_output);
      $fflush(log_file);
      finished.delete();
      $display("trial %0d: PRN %0d, %.2f dB-Hz, detected %0d, search cycles %0d", t, prn, cn0, e.detected,
               e.search_cycles);
    end
    $fclose(log_file);
  endtask
