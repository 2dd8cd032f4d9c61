module tb_dv_fe_xcheck;

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;

  localparam real FeRfPpm = 100.0;
  localparam int unsigned FeRfSeed = 13;
  localparam longint FeWatchdogCycles = 3_000_000;
  localparam string Band = {"--seed 31 --ca prn=4,cn0=50,dopp=900 --cw freq=2.2e6,jn=12 ",
                            "--pulse freq=0,phase=0.125,jn=25,period=2e-4,width=4e-6,start=1e-5"};

  `include "dv/common/nen_fe_bench.svh"

  // The model takes the entries the driver produced, in index order, and each ring sample is compared with it as
  // it leaves the front end. Entries that arrive while the core side is still in reset are dropped, so after a reset
  // the model starts at the first index that is not an overflow fill. A commit is adopted at the index the status
  // reports.
  chandle      model;
  longint      fed = -1;         // next entry to give the model, -1 until the first one after a reset is known
  longint      adopt_at = -1;    // index of a resolved commit not yet given to the model
  fe_cfg_t     adopt_cfg;
  bit          commit_open;
  fe_cfg_t     committed;
  fe_sample_t  dut_out[$];
  int unsigned samples_checked;
  int unsigned flushes_seen;
  int unsigned model_flushes;
  int unsigned time_losses;

  function automatic void feed_to(longint index);
    while (fed <= index) begin
      byte unsigned s = u_rf.sample_at(fed);
      if (fed == adopt_at) begin
        model_fe_commit(model, adopt_cfg);
        adopt_at = -1;
      end
      void'(nen_model_fe_entry(model, fed, int'(!u_rf.is_gap(fed)), int'($signed(s[3:0])), int'($signed(s[7:4]))));
      fed++;
    end
  endfunction

  function automatic void compare_outputs();
    longint idx;
    byte unsigned s;
    int f;
    if (fed < 0) begin
      foreach (dut_out[k]) begin
        if (!dut_out[k].overflow) begin
          fed = longint'(dut_out[k].index);
          feed_to(fed);
          break;
        end
      end
      if (fed < 0) return;
    end
    while (dut_out.size() > 0) begin
      fe_sample_t o = dut_out[0];
      feed_to(longint'(o.index));
      void'(dut_out.pop_front());
      check(nen_model_fe_pop(model, idx, s, f) != 0, $sformatf("front end gave index %0d, model nothing", o.index));
      if ((f & 8) != 0) model_flushes++;
      check(longint'(o.index) == idx, $sformatf("index %0d, model %0d", o.index, idx));
      check(o.sample == s && o.gap == f[0] && o.overflow == f[1] && o.blanked == f[2],
            $sformatf("index %0d: sample %02h gap %0d overflow %0d blanked %0d, model %02h %0d %0d %0d", idx,
                      o.sample, o.gap, o.overflow, o.blanked, s, f[0], f[1], f[2]));
      samples_checked++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (commit_open && !status.cfg_pending && !cfg_commit) begin
        commit_open = 1'b0;
        adopt_at = longint'(status.cfg_index);
        adopt_cfg = committed;
        check(adopt_at >= fed, $sformatf("commit adopted at %0d, already past", adopt_at));
      end
      if (ring_flush) flushes_seen++;
      if (time_lost) begin
        time_losses++;
        check(ring_flush, "time loss without a ring flush");
      end
      if (out_valid) dut_out.push_back(out);
      compare_outputs();
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================

  task automatic commit_cfg(fe_cfg_t c);
    int unsigned waited = 0;
    while (commit_open || adopt_at >= 0) @(negedge clk);
    @(negedge clk);
    cfg = c;
    committed = c;
    cfg_commit = 1'b1;
    commit_open = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    while (commit_open) begin
      @(negedge clk);
      check(++waited < 1000, "commit never adopted");
    end
  endtask

  function automatic fe_cfg_t plain_cfg();
    fe_cfg_t c = '0;
    c.gain = 8'd32;
    return c;
  endfunction

  task automatic run_samples(longint n);
    longint target;
    int unsigned waited = 0;
    while (fed < 0) begin
      @(negedge clk);
      check(++waited < 1000, "no sample after the reset");
    end
    target = fed + n;
    while (fed < target) begin
      @(negedge clk);
      check(++waited < 20 * n + 1000, "front end output stalled");
    end
  endtask

  // every status field against the model with no entry in flight
  task automatic compare_status();
    longint idx;
    byte unsigned s;
    int f;
    u_rf.stop();
    repeat (300) @(negedge clk);
    check(nen_model_fe_pop(model, idx, s, f) == 0, "model holds a sample the front end never gave");
    check(status.gaps == 32'(nen_model_fe_status(model, 2)), $sformatf("gaps %0d, model %0d", status.gaps,
                                                                      nen_model_fe_status(model, 2)));
    check(status.overflows == 32'(nen_model_fe_status(model, 3)), "overflow count");
    check(status.blanked == 32'(nen_model_fe_status(model, 4)), $sformatf("blanked %0d, model %0d",
                                                                          status.blanked,
                                                                          nen_model_fe_status(model, 4)));
    check(status.restarts == 16'(nen_model_fe_status(model, 5)), "restart count");
    check(status.agc_windows == 16'(nen_model_fe_status(model, 6)), $sformatf("AGC windows %0d, model %0d",
                                                                              status.agc_windows,
                                                                              nen_model_fe_status(model, 6)));
    for (int j = 0; j < FeNotches; j++) begin
      check(status.notch_z[j].i == 16'(nen_model_fe_status(model, 7 + 2 * j)) &&
            status.notch_z[j].q == 16'(nen_model_fe_status(model, 8 + 2 * j)),
            $sformatf("notch %0d zero (%0d, %0d), model (%0d, %0d)", j, status.notch_z[j].i, status.notch_z[j].q,
                      nen_model_fe_status(model, 7 + 2 * j), nen_model_fe_status(model, 8 + 2 * j)));
    end
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < AgcBins; b++) begin
        check(status.agc_bins[r][b] == AgcCountWidth'(nen_model_fe_status(model, 16 + 8 * r + b)),
              $sformatf("AGC rail %0d bin %0d: %0d, model %0d", r, b, status.agc_bins[r][b],
                        nen_model_fe_status(model, 16 + 8 * r + b)));
      end
    end
    check(status.band_gen == band_gen && band_gen == band_gen_t'(nen_model_fe_status(model, 0)),
          $sformatf("band generation %0d, model %0d", band_gen, nen_model_fe_status(model, 0)));
    u_rf.restart_clock();
  endtask

  initial begin
    fe_cfg_t c;
    rst_n = 1'b0;
    cfg = plain_cfg();
    cfg_commit = 1'b0;
    discontinuity_clear = 1'b0;
    model = nen_model_fe_new();
    model_fe_commit(model, cfg);
    nen_model_fe_reset(model, 0);
    if (u_rf.use_generator(Band) != 0) $fatal(1, "generator arguments refused");
    u_rf.set_gap_permille(3);
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    u_rf.release_reset();
    check(!time_lost, "time loss from the first band reset release");

    // every stage off: the ring sample is the input
    run_samples(3000);

    // DC removal, blanking, notch 0 and histograms
    c = plain_cfg();
    c.dc_enable = 1'b1;
    c.dc_shift = 5'd8;
    c.blank_enable = 1'b1;
    c.blank_threshold = 16'd180;
    c.blank_hold = 16'd10;
    c.notch[0] = '{enable: 1'b1, pole_shift: 3'd3, step_shift: 5'd8};
    c.gain = 8'd40;
    c.agc_window = 24'd4096;
    commit_cfg(c);
    run_samples(40000);

    // notch 1 in place of notch 0, a faster DC leak and a low gain
    c.notch[0].enable = 1'b0;
    c.notch[1] = '{enable: 1'b1, pole_shift: 3'd2, step_shift: 5'd7};
    c.dc_shift = 5'd4;
    c.gain = 8'd20;
    c.agc_window = 24'd1000;
    commit_cfg(c);
    run_samples(20000);
    compare_status();
    check(status.gaps > 0 && status.blanked > 0 && status.agc_windows > 0 && status.notch_z[1] != '0,
          $sformatf("stages not exercised: gaps %0d blanked %0d windows %0d", status.gaps, status.blanked,
                    status.agc_windows));

    // band reset in mid-stream: the index restarts at 0 under a new band generation
    fork
      u_rf.band_reset(5);
    join_none
    wait (time_lost);
    nen_model_fe_reset(model, 1);
    model_fe_commit(model, cfg);
    fed = -1;
    adopt_at = -1;
    run_samples(20000);
    compare_status();
    // one flush from the band reset event and one from each restart
    check(time_losses == 1 && model_flushes == 2 && flushes_seen == model_flushes + time_losses,
          $sformatf("%0d ring flushes, %0d time losses, %0d restarts in the model", flushes_seen, time_losses,
                    model_flushes));

    $display("samples %0d, checks %0d", samples_checked, checks);
    $display("PASS");
    $finish;
  end

endmodule
