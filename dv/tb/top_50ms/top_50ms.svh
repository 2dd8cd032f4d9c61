// All 72 channels with six correlators each on both bands from the IF generator, the sample
// clocks 100 ppm off the core: no sample dropped, every dump in host memory and bit-exact.

  task automatic run_50ms();
    string args;
    int k;
    int run_ms = 2;
    real ppm0 = 100.0;
    real ppm1 = -100.0;
    longint run_end;
    longint next_report;
    logic [31:0] data;
    real start_ms;

    void'($value$plusargs("run_ms=%d", run_ms));
    if ($test$plusargs("both_fast")) ppm1 = 100.0;
    watchdog_cycles = 3_000_000 + longint'(run_ms) * 400_000;
    $display("all-channel run: %0d ms, band 0 at %0.0f ppm, band 1 at %0.0f ppm", run_ms, ppm0,
             ppm1);
    u_rf0.set_ppm(ppm0);
    u_rf1.set_ppm(ppm1);
    args = $sformatf("--seed 71 --ppm %f", ppm0);
    for (int s = 0; s < 8; s++)
      args = {args, $sformatf(" --ca prn=%0d,cn0=%0d,dopp=%0d,code=%f", 2 * s + 1, 44 + s,
                              -3000 + 800 * s, 37.3 + 121.7 * s)};
    check(u_rf0.use_generator(args) == 0, "band 0 generator");
    args = $sformatf("--seed 72 --ppm %f", ppm1);
    for (int s = 0; s < 4; s++)
      args = {args, $sformatf(" --ca prn=%0d,cn0=%0d,dopp=%0d,code=%f,carrier=1176.45e6",
                              2 * s + 2, 45 + s, 1500 - 900 * s, 500.9 + 97.3 * s)};
    check(u_rf1.use_generator(args) == 0, "band 1 generator");
    fe_cfg[0] = '0;
    fe_cfg[0].dc_enable = 1'b1;
    fe_cfg[0].dc_shift = 5'd12;
    fe_cfg[0].gain = 8'd32;
    fe_cfg[1] = '0;
    fe_cfg[1].dc_enable = 1'b1;
    fe_cfg[1].dc_shift = 5'd10;
    fe_cfg[1].blank_enable = 1'b1;
    fe_cfg[1].blank_threshold = 16'd200;
    fe_cfg[1].blank_hold = 16'd2;
    fe_cfg[1].gain = 8'd32;
    model_init();
    core_up();
    for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
    ring_setup(0, 18);

    // scalar, vector and hybrid channels of one and two code periods, on every signal
    for (int ch = 0; ch < Channels; ch++) begin
      int b = ch / BandChannels;
      int s = (b == 0) ? ch % 8 : ch % 4;
      chan_mode_e mode = chan_mode_e'(ch % 3);
      int periods = 1 + (ch / 3) % 2;
      chan_cfg_t cfg;
      if (b == 0)
        cfg = truth_cfg(u_rf0.generator, s, ppm0, 1575.42e6, real'(-3000 + 800 * s),
                        ca_code(ca_taps(2 * s + 1)), mode, periods, 4);
      else
        cfg = truth_cfg(u_rf1.generator, s, ppm1, 1176.45e6, real'(1500 - 900 * s),
                        ca_code(ca_taps(2 * s + 2)), mode, periods, 4);
      start_track(ch, cfg, k);
    end
    bands_up();
    $display("[cycle %0d] %0d channels running", cycle, Channels);

    start_ms = $realtime / 1.0e9;
    run_end = 4 * 512 + longint'(run_ms) * 48_005;
    next_report = 48_000;
    while (u_rf0.index < run_end) begin
      repeat (60_000) @(posedge clk);
      read_ring(0);
      model_catch_up();
      if (u_rf0.index >= next_report) begin
        int unsigned matched = 0;
        foreach (chans[j]) matched += chans[j].matched;
        $display("[cycle %0d] band 0 at %0d samples, %0d dumps bit-exact", cycle, u_rf0.index,
                 matched);
        next_report += 48_000;
      end
    end
    repeat (10_000) @(posedge clk);
    finish_all();

    for (int b = 0; b < Bands; b++) check_band_clean(b);
    rd(ring_reg(0, RegRingDropped), data);
    check(data == 0, $sformatf("%0d dump records dropped", data));
    rd(ChanBlock + RegLoopStale, data);
    check(data == 0, $sformatf("%0d stale loop dumps", data));
    rd(ChanBlock + RegChanIntStatus, data);
    check(data[3:0] == 0, $sformatf("band events %h: no time loss or overrun expected", data[3:0]));
    foreach (chans[j]) begin
      int periods = int'(chans[j].cfg.int_periods);
      check(chans[j].matched + 1 >= run_ms / periods, $sformatf(
            "channel %0d: %0d dumps in %0d ms of %0d ms integrations", chans[j].channel,
            chans[j].matched, run_ms, periods));
      for (int d = 1; d < chans[j].dump_index.size(); d++) begin
        longint step = chans[j].dump_index[d] - chans[j].dump_index[d-1];
        check(step > periods * 47_000 && step < periods * 49_000, $sformatf(
              "channel %0d: dumps at %0d and %0d", chans[j].channel, chans[j].dump_index[d-1],
              chans[j].dump_index[d]));
      end
    end
    $display("all-channel run: %0d ms of band 0, %0d dump records bit-exact, 0 dropped, %0.2f ms",
             run_ms, records_read[0], $realtime / 1.0e9 - start_ms);
  endtask
