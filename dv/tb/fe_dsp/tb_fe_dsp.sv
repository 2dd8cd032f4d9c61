// Front-end arithmetic against the C model on generated IF with CW interference and pulses.
module tb_fe_dsp;

  import nen_pkg::*;

  import nen_model_dpi::*;

  localparam real FeRfPpm = 100.0;
  localparam int unsigned FeRfSeed = 3;
  localparam longint FeWatchdogCycles = 2_000_000;
  localparam longint Samples = 60000;
  localparam string GenArgs = {
    "--seed 21 --no-agc --gain 1.0 --ca prn=7,cn0=48,dopp=1500 ",
    "--cw freq=3.1e6,jn=6 --cw freq=-7.3e6,jn=3,phase=0.3 ",
    "--pulse freq=0.5e6,jn=25,period=50e-6,width=1e-6,start=20e-6"
  };
  localparam real CwHz[2] = '{3.1e6, -7.3e6};

  `include "dv/common/nen_fe_bench.svh"

  // SETTINGS LOG
  // Each adoption is recorded with the index the front end reports, and committed to the model
  // just before that entry, which the model then adopts like the design.
  fe_cfg_t adopted_cfg[longint unsigned];
  logic pending_q = 1'b0;
  fe_cfg_t committed;
  chandle model;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pending_q && !status.cfg_pending) adopted_cfg[status.cfg_index] = committed;
      pending_q <= status.cfg_pending;
    end
  end

  // OUTPUT MONITOR
  // Outputs wait in a queue until the entry that ends them is known, which is the next output
  // that is not an overflow fill. The entry is built from the RF record of that index and fed to
  // the model, and the model's ring samples are compared with the queue in order.
  fe_sample_t waiting[$];
  longint compared;
  longint blanked_seen;
  longint gaps_seen;
  longint overflow_seen;
  bit flush_seen;
  longint last_out;

  task automatic compare_entry(fe_sample_t entry);
    longint unsigned k;
    byte unsigned raw;
    longint model_index;
    byte unsigned model_sample;
    int model_flags;
    fe_sample_t got;
    k   = entry.index;
    raw = u_rf.sample_at(longint'(k));
    if (adopted_cfg.exists(k)) model_fe_commit(model, adopted_cfg[k]);
    void'(nen_model_fe_entry(
        model,
        longint'(k),
        u_rf.is_gap(
            longint'(k)
        ) ? 0 : 1,
        int'(signed'(raw[3:0])),
        int'(signed'(raw[7:4]))
    ));
    while (nen_model_fe_pop(
        model, model_index, model_sample, model_flags
    ) != 0) begin
      check(waiting.size() != 0, $sformatf("model sample %0d has no design sample", model_index));
      got = waiting.pop_front();
      check(longint'(got.index) == model_index, $sformatf(
            "index %0d, model %0d", got.index, model_index));
      check(
          got.sample == sample_t'(model_sample), $sformatf(
          "index %0d sample %02h, model %02h (input %02h)", got.index, got.sample, model_sample, raw
          ));
      check({got.blanked, got.overflow, got.gap} == 3'(model_flags), $sformatf(
            "index %0d flags %03b, model %03b",
            got.index,
            {
              got.blanked, got.overflow, got.gap
            },
            model_flags[2:0]
            ));
      if (model_flags[3]) check(flush_seen, $sformatf("no ring flush before index %0d", got.index));
      flush_seen = 1'b0;
      compared++;
      if (got.blanked) blanked_seen++;
      if (got.gap) gaps_seen++;
      if (got.overflow) overflow_seen++;
    end
    check(waiting.size() == 0, $sformatf("design sample %0d has no model sample", entry.index));
  endtask

  always @(posedge clk) begin
    if (rst_n && ring_flush) flush_seen = 1'b1;
    if (rst_n && out_valid) begin
      waiting.push_back(out);
      last_out = longint'(out.index);
      if (!out.overflow) compare_entry(out);
    end
  end

  // STIMULUS
  task automatic commit(fe_cfg_t c);
    @(negedge clk);
    cfg = c;
    committed = c;
    cfg_commit = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    wait (!status.cfg_pending);
  endtask

  initial begin
    fe_cfg_t c;
    real f_est;
    int zr;
    int zi;
    bit matched[2];

    model = nen_model_fe_new();
    c = '0;
    c.dc_enable = 1'b1;
    c.dc_shift = 5'd12;
    c.blank_enable = 1'b1;
    c.blank_threshold = 16'd200;
    c.blank_hold = 16'd8;
    c.notch[0] = '{enable: 1'b1, pole_shift: 3'd4, step_shift: 5'd4};
    c.notch[1] = '{enable: 1'b1, pole_shift: 3'd4, step_shift: 5'd9};
    c.gain = 8'd40;
    c.agc_window = 24'd4096;
    cfg = c;
    committed = c;
    pending_q = 1'b1;

    if (u_rf.use_generator(GenArgs) != 0) $fatal(1, "generator arguments");
    u_rf.set_gap_permille(2);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    u_rf.release_reset();

    // change settings mid-stream at about a third of the run
    wait (last_out > Samples / 3);
    c.notch[1].step_shift = 5'd10;
    c.blank_hold = 16'd3;
    c.agc_window = 24'd1000;
    commit(c);

    // a notch switched off and on again restarts from zero
    wait (last_out > Samples / 2);
    c.notch[0].enable = 1'b0;
    commit(c);
    wait (last_out > Samples / 2 + 3000);
    c.notch[0].enable = 1'b1;
    commit(c);

    wait (last_out > Samples);
    u_rf.stop_clock = 1'b1;
    repeat (200) @(posedge clk);

    // final state against the model
    for (int n = 0; n < 2; n++) begin
      check(longint'(status.notch_z[n].i) == nen_model_fe_status(model, 7 + 2 * n), $sformatf(
            "notch %0d zero I", n));
      check(longint'(status.notch_z[n].q) == nen_model_fe_status(model, 8 + 2 * n), $sformatf(
            "notch %0d zero Q", n));
    end
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < int'(AgcBins); b++) begin
        check(longint'(status.agc_bins[r][b]) == nen_model_fe_status(model, 16 + 8 * r + b),
              $sformatf("histogram %0d bin %0d", r, b));
      end
    end
    check(longint'(status.agc_windows) == nen_model_fe_status(model, 6), "histogram windows");
    check(longint'(status.cfg_index) == nen_model_fe_status(model, 1), "settings index");
    check(status.agc_windows > 16'd20, "histograms published");

    // both notches converged on the two interferers
    matched = '{1'b0, 1'b0};
    for (int n = 0; n < 2; n++) begin
      zr = int'(status.notch_z[n].i);
      zi = int'(status.notch_z[n].q);
      f_est = $atan2(real'(zi), real'(zr)) / (2.0 * 3.141592653589793) * 48.0e6;
      $display("notch %0d: zero (%0d, %0d), %.3f MHz", n, zr, zi, f_est / 1.0e6);
      for (int j = 0; j < 2; j++) begin
        if (f_est > CwHz[j] - 0.2e6 && f_est < CwHz[j] + 0.2e6) matched[j] = 1'b1;
      end
    end
    check(matched[0] && matched[1], "notches did not converge on both interferers");

    // counters
    check(blanked_seen > 100, "no pulses blanked");
    check(gaps_seen > 20, "no gaps seen");
    check(status.blanked == FeCountWidth'(blanked_seen), "blank counter");
    check(status.gaps == FeCountWidth'(gaps_seen), "gap counter");
    check(status.overflows == FeCountWidth'(overflow_seen), "overflow counter");
    // only the samples before the write side opened are dropped, and they are the leading fill
    check(status.dropped == FeCountWidth'(overflow_seen) && overflow_seen < 16, "samples dropped");
    check(compared > Samples && waiting.size() == 0, "samples compared");
    $display("compared %0d samples, %0d blanked, %0d gaps, %0d leading fill", compared,
             blanked_seen, gaps_seen, overflow_seen);
    $display("checks %0d", checks);
    if (checks == 0) $fatal(1, "no checks");
    $display("PASS");
    $finish;
  end

endmodule
