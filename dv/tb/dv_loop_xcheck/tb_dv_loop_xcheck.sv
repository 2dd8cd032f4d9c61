module tb_dv_loop_xcheck;

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;

  localparam int Channels = 72;
  localparam int Dumps = 4000;
  localparam longint TbWatchdogCycles = 2_000_000;
  localparam int unsigned TbRandomSeed = 32'h600d_f00d;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle;

  always #(1302.083ps) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `include "nen_loop_dut.svh"

  // ==========================================================================
  // CHECKS
  // ==========================================================================

  `include "nen_tb_checks.svh"

  // Every accepted dump is run through the model in acceptance order. The engine issues in that order, so its
  // updates and stale reports come out in the same order.
  typedef struct {
    bit           stale;
    loop_update_t update;
    dump_t        dump;
  } expect_t;

  chandle       model;
  expect_t      expected[$];
  int unsigned  in_flight[Channels];
  longint       last_dump_cycle[Channels];
  channel_gen_t generation[Channels];
  int unsigned  updates_seen;
  int unsigned  stales_seen;
  int unsigned  vector_dumps;
  loop_coef_t   coef_of[Channels];
  longint       burst_first;
  longint       burst_last;
  int unsigned  burst_updates;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dump_valid && dump_ready) begin
        automatic loop_update_t u;
        automatic int r = model_loop_dump(model, dump, u);
        last_dump_cycle[dump.channel] = cycle;
        if (r == 1) expected.push_back('{stale: 1'b0, update: u, dump: dump});
        else if (r == -1) expected.push_back('{stale: 1'b1, update: u, dump: dump});
        else vector_dumps++;
      end
      if (update_valid) begin
        automatic expect_t e;
        check(expected.size() > 0, $sformatf("update for channel %0d with nothing expected", update.channel));
        e = expected.pop_front();
        check(!e.stale, $sformatf("update for channel %0d, the model dropped that dump as stale", update.channel));
        if (update != e.update)
          $display("dump mode %s valid %0d E (%0d,%0d) P (%0d,%0d) L (%0d,%0d)\n prop %0d/%0d vel %0d/%0d aid %0d/%0d pll %0d/%0d %0d/%0d %0d/%0d fll %0d/%0d %0d/%0d",
                   e.dump.mode.name(), e.dump.flags.valid, e.dump.acc[TapEarly].i, e.dump.acc[TapEarly].q,
                   e.dump.acc[TapPrompt].i, e.dump.acc[TapPrompt].q, e.dump.acc[TapLate].i, e.dump.acc[TapLate].q,
                   coef_of[update.channel].dll_prop.mant, coef_of[update.channel].dll_prop.shift,
                   coef_of[update.channel].dll_vel.mant, coef_of[update.channel].dll_vel.shift,
                   coef_of[update.channel].code_aid.mant, coef_of[update.channel].code_aid.shift,
                   coef_of[update.channel].pll_prop.mant, coef_of[update.channel].pll_prop.shift,
                   coef_of[update.channel].pll_vel.mant, coef_of[update.channel].pll_vel.shift,
                   coef_of[update.channel].pll_acc.mant, coef_of[update.channel].pll_acc.shift,
                   coef_of[update.channel].fll_vel.mant, coef_of[update.channel].fll_vel.shift,
                   coef_of[update.channel].fll_acc.mant, coef_of[update.channel].fll_acc.shift);
        check(update == e.update, $sformatf("channel %0d gen %0d: update (%h, %h), model (%h, %h)", update.channel,
                                            update.generation, update.carr_correction, update.code_correction,
                                            e.update.carr_correction, e.update.code_correction));
        updates_seen++;
        if (burst_first >= 0) begin
          burst_updates++;
          burst_last = cycle;
        end
      end
      if (stale_valid) begin
        automatic expect_t e;
        check(expected.size() > 0, "stale report with nothing expected");
        e = expected.pop_front();
        check(e.stale && stale_channel == e.dump.channel, $sformatf("stale report for channel %0d", stale_channel));
        stales_seen++;
      end
      check(!(update_valid && stale_valid), "update and stale report together");
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================

  // largest shift that keeps the mantissa within 16 bits
  function automatic loop_gain_t gain(real value, real scale);
    loop_gain_t g = '0;
    if (value == 0.0) return g;
    for (int shift = 63; shift >= 0; shift--) begin
      real m = value * scale / (2.0 ** shift);
      if ((m >= 16384.0 || m <= -16384.0) && m < 32767.5 && m > -32768.5) begin
        g.mant = 16'($rtoi(m >= 0 ? m + 0.5 : m - 0.5));
        g.shift = 6'(shift);
        return g;
      end
    end
    return g;
  endfunction

  function automatic loop_coef_t random_coef(int c);
    loop_coef_t k = '0;
    real bn = 2.0 + real'(pick(28));
    real w = bn / 0.7845;
    real t = 0.001 * real'(1 + pick(20));
    real fs = 48.0e6;
    real p64 = 18446744073709551616.0;
    k.fll_four_quadrant = (c % 5 == 0);
    k.pll_prop = gain(2.4 * w / fs, p64);
    k.pll_vel = gain(1.1 * w * w * t / fs, p64);
    k.pll_acc = (c % 3 == 0) ? '0 : gain(w * w * w * t * t / fs, p64);
    k.fll_vel = (c % 4 == 0) ? gain(1.414 * 10.0 / fs, p64) : '0;
    k.fll_acc = (c % 4 == 0) ? gain(100.0 * t / fs, p64) : '0;
    k.dll_prop = gain(4.0 * 1.0 * 0.5 / fs, p64 * 4.0);
    k.dll_vel = (c % 2 == 0) ? gain(0.5 * t / fs, p64 * 4.0) : '0;
    k.code_aid = gain(1.0 / 1540.0, 281474976710656.0);
    if (c % 7 == 3) begin
      k.pll_prop = '{mant: 16'(next_random()), shift: 6'(next_random())};
      k.dll_prop = '{mant: 16'(next_random()), shift: 6'(next_random())};
      k.code_aid = '{mant: 16'(next_random()), shift: 6'(next_random())};
    end
    return k;
  endfunction

  function automatic acc_t scaled(real v);
    if (v > 2147483647.0) return 32'sh7fff_ffff;
    if (v < -2147483648.0) return 32'sh8000_0000;
    return acc_t'($rtoi(v));
  endfunction

  function automatic dump_t random_dump(int c);
    dump_t d = '0;
    real mag = 10.0 ** (2.0 + real'(pick(800)) / 100.0);
    real ph = real'(pick(6284)) / 1000.0;
    real spread = real'(pick(1000)) / 1000.0;
    d.channel = channel_t'(c);
    d.generation = generation[c];
    d.mode = (pick(10) == 0) ? chan_mode_e'(pick(3)) : chan_mode_e'(c % 3);
    d.flags.valid = pick(12) != 0;
    for (int t = 0; t < Taps; t++) begin
      real m = mag * ((t == TapPrompt) ? 1.0 : spread * real'(pick(1000)) / 1000.0);
      d.acc[t].i = scaled(m * $cos(ph + real'(pick(100)) / 1000.0));
      d.acc[t].q = scaled(m * $sin(ph + real'(pick(100)) / 1000.0));
    end
    case (pick(16))
      0: d.acc = '0;
      1: begin
        d.acc[TapPrompt].i = 32'sh7fff_ffff;
        d.acc[TapPrompt].q = 32'sh8000_0000;
        d.acc[TapEarly].i = 32'sh8000_0000;
        d.acc[TapLate].q = 32'sh7fff_ffff;
      end
      2: begin
        d.acc[TapEarly] = '0;
        d.acc[TapLate] = '0;
      end
      3: begin
        d.acc = '0;
        d.acc[pick(6)].i = acc_t'($signed(next_random()));
      end
      4: begin
        d.acc[TapPrompt].q = '0;
      end
      5: begin
        d.acc[TapPrompt].i = '0;
      end
      default: ;
    endcase
    return d;
  endfunction

  task automatic send_commit(int c);
    generation[c] = channel_gen_t'(generation[c] + 1);
    @(negedge clk);
    commit.channel = channel_t'(c);
    commit.generation = generation[c];
    commit_valid = 1'b1;
    do @(posedge clk); while (!commit_ready);
    nen_model_loop_commit(model, c, int'(generation[c]));
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  task automatic send_coef(int c);
    @(negedge clk);
    coef.channel = channel_t'(c);
    coef.coef = random_coef(c);
    coef_valid = 1'b1;
    do @(posedge clk); while (!coef_ready);
    model_loop_coef(model, c, coef.coef);
    coef_of[c] = coef.coef;
    @(negedge clk);
    coef_valid = 1'b0;
  endtask

  // A commit or coefficient write goes only to a channel with no dump in the engine, so its place among the dumps
  // is not a race.
  function automatic bit quiet(int c);
    return cycle - last_dump_cycle[c] > 72 * 16 + 200;
  endfunction

  task automatic send_dump(dump_t d, bit stale);
    if (stale) d.generation = channel_gen_t'(d.generation - 1);
    @(negedge clk);
    dump = d;
    dump_valid = 1'b1;
    do @(posedge clk); while (!dump_ready);
    @(negedge clk);
    dump_valid = 1'b0;
  endtask

  initial begin
    int sent = 0;
    burst_first = -1;
    hold_in_reset();
    model = nen_model_loop_new();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // after reset every channel is generation 0, scalar, zero coefficients
    for (int c = 0; c < Channels; c++) begin
      last_dump_cycle[c] = -1000;
      generation[c] = 0;
    end
    send_dump(random_dump(0), 1'b0);
    repeat (200) @(negedge clk);
    for (int c = 0; c < Channels; c++) begin
      send_coef(c);
      if (c % 2 == 0) send_commit(c);
    end

    // every gain shift of the carrier aid, with a carrier correction of either sign and no code error
    for (int shift = 0; shift < 64; shift++) begin
      for (int sign = 0; sign < 2; sign++) begin
        loop_coef_t k = '0;
        dump_t d = '0;
        k.pll_prop = '{mant: 16'sd16384, shift: 6'd40};
        k.code_aid = '{mant: -16'sd27594, shift: 6'(shift)};
        @(negedge clk);
        coef.channel = channel_t'(71);
        coef.coef = k;
        coef_valid = 1'b1;
        do @(posedge clk); while (!coef_ready);
        model_loop_coef(model, 71, k);
        coef_of[71] = k;
        @(negedge clk);
        coef_valid = 1'b0;
        send_commit(71);
        d.channel = channel_t'(71);
        d.generation = generation[71];
        d.mode = ModeScalar;
        d.flags.valid = 1'b1;
        d.acc[TapPrompt].i = 32'sd1000000;
        d.acc[TapPrompt].q = sign ? -32'sd30000 : 32'sd30000;
        d.acc[TapEarly].i = 32'sd500000;
        d.acc[TapLate].i = 32'sd500000;
        send_dump(d, 1'b0);
        repeat (120) @(negedge clk);
      end
    end

    // random traffic, bursts of back-to-back dumps among quiet periods
    while (sent < Dumps) begin
      automatic int c = int'(pick(Channels));
      if (pick(60) == 0 && quiet(c)) begin
        if (pick(2) == 0) send_commit(c);
        else send_coef(c);
      end else begin
        send_dump(random_dump(c), pick(25) == 0);
        sent++;
        if (pick(8) == 0) repeat (pick(200)) @(negedge clk);
      end
    end

    // 72 scalar dumps offered in consecutive cycles, one per channel: the last update within 1,210 cycles
    repeat (1500) @(negedge clk);
    burst_updates = 0;
    burst_first = -1;
    @(negedge clk);
    for (int c = 0; c < Channels; c++) begin
      dump = random_dump(c);
      dump.mode = ModeScalar;
      dump.generation = generation[c];
      dump_valid = 1'b1;
      do @(posedge clk); while (!dump_ready);
      if (burst_first < 0) burst_first = cycle;
      @(negedge clk);
    end
    dump_valid = 1'b0;
    repeat (2000) @(negedge clk);
    check(burst_updates == Channels, $sformatf("%0d updates from the burst", burst_updates));
    check(burst_last - burst_first <= 1210, $sformatf("last update %0d cycles after the first dump",
                                                      burst_last - burst_first));
    $display("72-dump burst: last update %0d cycles after the first dump", burst_last - burst_first);

    check(expected.size() == 0, $sformatf("%0d updates never came", expected.size()));
    check(updates_seen > Dumps / 2 && stales_seen > 0 && vector_dumps > 0,
          $sformatf("updates %0d, stale %0d, vector %0d", updates_seen, stales_seen, vector_dumps));
    $display("updates %0d, stale %0d, vector dumps %0d, checks %0d", updates_seen, stales_seen, vector_dumps,
             checks);
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
