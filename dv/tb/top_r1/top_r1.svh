// All 72 channels in scalar mode dumping in the same millisecond. Every dump is checked against
// the model, and every loop update is followed at the lane ports from its dump to the pass that
// applies it.

  localparam int R1Budget = 3840;  // core cycles, 10 us

  bind nen_lane nen_top_lane_probe #(
      .LANE(LANE)
  ) u_probe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_i      (dispatch_i),
      .done_valid_o    (done_valid_o),
      .done_o          (done_o),
      .dump_valid_o    (dump_valid_o),
      .dump_ready_i    (dump_ready_i),
      .dump_o          (dump_o),
      .update_valid_i  (update_valid_i),
      .update_i        (update_i)
  );

  typedef struct {
    realtime dump_ps;
    realtime update_ps;
    longint  index;
    bit      updated;
  } r1_pending_t;

  // Dumps, updates and resumed passes of every context, in port order. Returns the number of
  // updates followed to their pass.
  task automatic r1_latency(realtime end_ps);
    r1_pending_t pending[72][$];
    realtime resumed_dump_ps[72];
    bit waiting_done[72];
    int unsigned followed = 0;
    int unsigned worst_update = 0;
    int unsigned worst_dispatch = 0;
    int unsigned worst_done = 0;
    int unsigned over_budget = 0;
    longint histogram[8];
    foreach (nen_top_probe_pkg::events[i]) begin
      nen_top_probe_pkg::probe_event_t e = nen_top_probe_pkg::events[i];
      int ch = 12 * e.lane + e.ctx;
      case (e.kind)
        nen_top_probe_pkg::ProbeDump: begin
          r1_pending_t p;
          p.dump_ps = e.time_ps;
          p.index = e.index;
          p.updated = 1'b0;
          pending[ch].push_back(p);
        end
        nen_top_probe_pkg::ProbeUpdate: begin
          int unsigned cycles;
          check(pending[ch].size() > 0, $sformatf("channel %0d: update with no dump", ch));
          pending[ch][0].update_ps = e.time_ps;
          pending[ch][0].updated = 1'b1;
          cycles = int'((e.time_ps - pending[ch][0].dump_ps) / CorePeriodPs + 0.5);
          if (cycles > worst_update) worst_update = cycles;
        end
        nen_top_probe_pkg::ProbeDispatch: begin
          if (e.flag) begin
            r1_pending_t p;
            int unsigned cycles;
            check(pending[ch].size() > 0, $sformatf("channel %0d: resumed with no dump", ch));
            p = pending[ch].pop_front();
            check(p.updated, $sformatf("channel %0d: resumed at %0d before its update", ch,
                                       e.index));
            check(e.index == p.index, $sformatf(
                  "channel %0d: update of the dump at %0d takes effect at %0d", ch, p.index,
                  e.index));
            cycles = int'((e.time_ps - p.dump_ps) / CorePeriodPs + 0.5);
            if (cycles > worst_dispatch) worst_dispatch = cycles;
            if (cycles > R1Budget) over_budget++;
            histogram[(cycles / 512 < 7) ? cycles / 512 : 7]++;
            resumed_dump_ps[ch] = p.dump_ps;
            waiting_done[ch] = 1'b1;
            followed++;
          end
        end
        default: begin
          if (waiting_done[ch]) begin
            int unsigned cycles = int'((e.time_ps - resumed_dump_ps[ch]) / CorePeriodPs + 0.5);
            if (cycles > worst_done) worst_done = cycles;
            waiting_done[ch] = 1'b0;
          end
        end
      endcase
    end
    // only dumps of the last few microseconds may still wait for their pass
    foreach (pending[ch]) begin
      foreach (pending[ch][j]) begin
        check(end_ps - pending[ch][j].dump_ps < R1Budget * CorePeriodPs, $sformatf(
              "channel %0d: dump at %0d never resumed", ch, pending[ch][j].index));
      end
    end
    $display("R1: %0d updates followed, each taking effect at its dump sample", followed);
    $display("R1: worst dump to update written %0d cycles", worst_update);
    $display("R1: worst dump to resumed pass dispatched %0d cycles (budget %0d, 10 us)",
             worst_dispatch, R1Budget);
    $display("R1: worst dump to resumed pass written back %0d cycles", worst_done);
    for (int h = 0; h < 8; h++)
      $display("R1:   dispatched %0d to %0d cycles after the dump: %0d", 512 * h, 512 * h + 511,
               histogram[h]);
    check(followed >= 72 * 2, $sformatf("only %0d updates followed", followed));
    check(over_budget == 0, $sformatf("%0d updates dispatched later than %0d cycles after the dump",
                                      over_budget, R1Budget));
  endtask

  task automatic run_r1();
    string args;
    int k;
    longint run_end;
    longint rounds;
    realtime end_ps;

    watchdog_cycles = 20_000_000;
    u_rf0.set_ppm(100.0);
    u_rf1.set_ppm(100.0);
    args = "--seed 61 --ppm 100";
    for (int s = 0; s < 4; s++)
      args = {args, $sformatf(" --ca prn=%0d,cn0=%0d,dopp=%0d,code=%f", s + 1, 46 + s, 900 - 700 * s,
                              100.2 + 0.7 * s)};
    check(u_rf0.use_generator(args) == 0, "band 0 generator");
    args = "--seed 62 --ppm 100";
    for (int s = 0; s < 4; s++)
      args = {args, $sformatf(" --ca prn=%0d,cn0=%0d,dopp=%0d,code=%f,carrier=1176.45e6", s + 5,
                              47 + s, -800 + 500 * s, 300.1 + 0.6 * s)};
    check(u_rf1.use_generator(args) == 0, "band 1 generator");
    for (int b = 0; b < Bands; b++) begin
      fe_cfg[b] = '0;
      fe_cfg[b].gain = 8'd32;
    end
    model_init();
    core_up();
    ring_setup(0, 18);

    for (int ch = 0; ch < 72; ch++) begin
      int b = ch / 36;
      int s = ch % 4;
      chan_cfg_t cfg;
      if (b == 0)
        cfg = truth_cfg(u_rf0.generator, s, 100.0, 1575.42e6, real'(900 - 700 * s),
                        ca_code(ca_taps(s + 1)), ModeScalar, 1, 4);
      else
        cfg = truth_cfg(u_rf1.generator, s, 100.0, 1176.45e6, real'(-800 + 500 * s),
                        ca_code(ca_taps(s + 5)), ModeScalar, 1, 4);
      start_track(ch, cfg, k);
    end
    nen_top_probe_pkg::enabled = 1'b1;
    bands_up();
    $display("[cycle %0d] 72 channels running", cycle);

    rounds = 2;
    void'($value$plusargs("r1_ms=%d", rounds));
    run_end = 4 * 512 + (rounds + 1) * 48_005 + 2000;
    run_and_compare(run_end, 40_000);
    end_ps = $realtime;
    nen_top_probe_pkg::enabled = 1'b0;
    finish_all();

    // every channel dumps in every millisecond, and all 72 in the same one
    for (int r = 0; r < rounds; r++) begin
      longint lo = 64'h7fff_ffff_ffff_ffff;
      longint hi = 0;
      foreach (chans[j]) begin
        check(chans[j].matched > r, $sformatf("channel %0d: %0d dumps", chans[j].channel,
                                             chans[j].matched));
        if (chans[j].dump_index[r] < lo) lo = chans[j].dump_index[r];
        if (chans[j].dump_index[r] > hi) hi = chans[j].dump_index[r];
      end
      $display("R1: dump %0d of every channel between samples %0d and %0d", r, lo, hi);
      check(hi - lo < 48_000, $sformatf("dump %0d spread over %0d samples", r, hi - lo));
    end
    r1_latency(end_ps);
    foreach (chans[j])
      check(chans[j].matched >= rounds, $sformatf("channel %0d: only %0d dumps bit-exact",
                                                 chans[j].channel, chans[j].matched));
    $display("R1: 72 channels, %0d dumps bit-exact", records_read[0]);
  endtask
