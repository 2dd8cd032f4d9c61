// Unit testbench of the lock unit against the C reference model, with synthesized dumps at set C/N0.
`timescale 1ns / 1ps

module tb_lock_unit;
  import nen_pkg::*;

  import "DPI-C" function void lock_dpi_reset();
  import "DPI-C" function void lock_dpi_cfg(input int values[6]);
  import "DPI-C" function void lock_dpi_channel(
    input int channel,
    input int period,
    input int window
  );
  import "DPI-C" function void lock_dpi_process(
    input int channel,
    input int generation,
    input longint index,
    input int code_epoch,
    input int flags,
    input int acc[4],
    output int result[9],
    output longint words[8]
  );
  import "DPI-C" function void synth_setup(
    input int channel,
    input real cn0_dbhz,
    input int ms,
    input int data,
    input longint start,
    input int bit_offset,
    input real phase,
    input longint seed
  );
  import "DPI-C" function void synth_signal(
    input int channel,
    input int on
  );
  import "DPI-C" function void synth_next(
    input int channel,
    output int acc[4],
    output longint index,
    output int code_epoch
  );
  import "DPI-C" function void synth_slip(input int channel);
  import "DPI-C" function int synth_bit(
    input int channel,
    input longint bit_edge
  );
  import "DPI-C" function int synth_samples(input int channel);

  localparam int unsigned Channels = nen_channels(NEN_CFG_DEFAULT);
  localparam longint unsigned Watchdog = 2_000_000;
  localparam logic [31:0] Base = 32'h0003_0000;
  localparam real Tolerance = 1.0;  // dB, the specification's figure
  localparam int unsigned Sets = 3;
  localparam int unsigned Levels = 5;
  localparam int unsigned FastWindow = 12;  // 1 ms integrations
  localparam int unsigned SlowWindow = 9;  // 20 ms integrations
  localparam int unsigned Windows = 3;
  localparam int unsigned ResultLatency = 15;  // rising edges after the one that takes a dump

  // register offsets
  localparam logic [31:0] RegId = 32'h000;
  localparam logic [31:0] RegLossStatus = 32'h020;
  localparam logic [31:0] RegLossEnable = 32'h030;
  localparam logic [31:0] RegSyncStatus = 32'h040;
  localparam logic [31:0] RegSlipStatus = 32'h060;
  localparam logic [31:0] RegSlipEnable = 32'h070;
  localparam logic [31:0] RegSyncCtrl = 32'h084;
  localparam logic [31:0] RegRecordBits = 32'h088;
  localparam logic [31:0] RegLocked = 32'h0A0;
  localparam logic [31:0] RegSynced = 32'h0B0;
  localparam logic [31:0] RegChanCfg = 32'h200;
  localparam logic [31:0] RegChanEstimate = 32'h400;
  localparam logic [31:0] RegChanStatus = 32'h600;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic dump_valid = 1'b0;
  logic dump_ready;
  dump_t dump = '0;
  logic rec_valid;
  logic rec_ready = 1'b0;
  record_t rec;
  axil_req_t host_req;
  axil_req_t manual_req = '0;
  bit manual = 0;
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  epoch_status_t epoch_status = '0;
  logic [Channels-1:0] locked;
  logic irq;

  assign axil_req = manual ? manual_req : host_req;

  nen_axil_host #(
      .SEED(5)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n && !manual),
      .req_o (host_req),
      .rsp_i (axil_rsp)
  );

  nen_lock #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dump_valid_i  (dump_valid),
      .dump_ready_o  (dump_ready),
      .dump_i        (dump),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .epoch_status_i(epoch_status),
      .locked_o      (locked),
      .irq_o         (irq)
  );

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================

  typedef struct {
    int channel;
    int generation;
    int result[9];
    longint accepted;  // cycle of the rising edge that took the dump
  } expect_t;

  typedef struct {
    int channel;
    longint words[8];
  } record_expect_t;

  expect_t expected[$];
  record_expect_t expected_records[$];
  longint unsigned cycle = 0;
  longint checks = 0;
  int window_results = 0;
  int cn0_checks = 0;
  int bit_checks = 0;
  int records_seen = 0;
  int syncs_seen = 0;
  int slips_seen = 0;
  int losses_seen = 0;
  real worst_error = 0.0;

  // truth per channel
  real cn0_set[Channels];
  bit check_cn0[Channels];
  bit check_bits[Channels];
  bit expect_locked[Channels];
  int generation[Channels];
  int last_cn0[Channels];
  int last_pli[Channels];
  bit model_locked[Channels];
  bit loss_flag[Channels];
  bit sync_flag[Channels];
  bit slip_flag[Channels];
  int slip_count[Channels];
  bit signal_gone[Channels];
  int gone_windows[Channels];

  // record port: probability of taking the record offered, in percent
  int take_percent = 50;
  int take_every = 0;  // when nonzero, take only in every n-th cycle
  int longest_low = 0;

  function automatic void fail(string message);
    $fatal(1, "lock_unit: %s", message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("watchdog expired");
  end

  // both bypass paths of the state RAM
  int bypass_write = 0;
  int bypass_late = 0;

  always @(negedge clk) begin
    if (rst_n && u_dut.u_core.term_valid) begin
      if (u_dut.u_core.hit_write) bypass_write++;
      else if (u_dut.u_core.hit_late) bypass_late++;
    end
  end

  // Results and records are sampled at the falling bit_edge, where every output is settled.
  initial
    forever begin
      @(negedge clk);
      if (rst_n && u_dut.result_valid) begin
        lock_result_t r;
        expect_t e;
        r = u_dut.result;
        if (expected.size() == 0)
          fail($sformatf("result of channel %0d with nothing expected", r.channel));
        e = expected.pop_front();
        if (longint'(cycle) - e.accepted != longint'(ResultLatency)) begin
          fail($sformatf(
               "result of channel %0d %0d cycles after its dump, %0d expected",
               r.channel,
               longint'(cycle) - e.accepted,
               ResultLatency
               ));
        end
        if (int'(r.channel) != e.channel || int'(r.generation) != (e.generation & 255) ||
            int'(r.restart) != e.result[0] || int'(r.window_end) != e.result[1] ||
            int'(r.cn0) != e.result[2] || int'(r.pli) != e.result[3] || int'(r.lock) != e.result[4] ||
            int'(r.sync) != e.result[5] || int'(r.bit_phase) != e.result[6] ||
            int'(r.slip) != e.result[7] || int'(r.record) != e.result[8]) begin
          fail($sformatf(
               "channel %0d result restart %0d end %0d cn0 %0d pli %0d lock %0d sync %0d phase %0d slip %0d rec %0d, model %p",
               r.channel,
               r.restart,
               r.window_end,
               r.cn0,
               r.pli,
               r.lock,
               r.sync,
               r.bit_phase,
               r.slip,
               r.record,
               e.result
               ));
        end
        checks++;
        if (r.sync) begin
          syncs_seen++;
          sync_flag[e.channel] = 1'b1;
        end
        if (r.slip) begin
          slips_seen++;
          slip_flag[e.channel] = 1'b1;
          slip_count[e.channel]++;
        end
        if (r.window_end) begin
          real error;
          window_results++;
          if (model_locked[e.channel] && !r.lock) begin
            losses_seen++;
            loss_flag[e.channel] = 1'b1;
          end
          model_locked[e.channel] = r.lock;
          last_cn0[e.channel] = int'(r.cn0);
          last_pli[e.channel] = int'(r.pli);
          if (check_cn0[e.channel]) begin
            error = real'(r.cn0) / 256.0 - cn0_set[e.channel];
            if (error < 0) error = -error;
            if (error > worst_error) worst_error = error;
            if (error > Tolerance) begin
              fail($sformatf(
                   "channel %0d: C/N0 %.2f dB-Hz against %.1f set",
                   e.channel,
                   real'(r.cn0) / 256.0,
                   cn0_set[e.channel]
                   ));
            end
            cn0_checks++;
          end
          if (signal_gone[e.channel]) begin
            gone_windows[e.channel]++;
            if (gone_windows[e.channel] == 1 && r.lock) begin
              fail($sformatf("channel %0d kept lock in the first window without signal", e.channel
                   ));
            end
          end
          if (expect_locked[e.channel] && !r.lock) begin
            fail($sformatf(
                 "channel %0d not locked at %.1f dB-Hz (cn0 %0d pli %0d)",
                 e.channel,
                 cn0_set[e.channel],
                 r.cn0,
                 r.pli
                 ));
          end
        end
        if (r.restart) model_locked[e.channel] = 1'b0;
      end
    end

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        rec_ready = 1'b0;
      end else begin
        // the ready decided here meets this cycle's valid at the next rising edge
        if (take_every != 0) rec_ready = (cycle % longint'(take_every)) == 0;
        else rec_ready = ($urandom_range(0, 99) < take_percent);
        if (rec_valid && rec_ready) begin
          record_expect_t e;
          rec_header_t header;
          int count;
          int period;
          if (expected_records.size() == 0) fail("record with nothing expected");
          e = expected_records.pop_front();
          for (int w = 0; w < 8; w++) begin
            if (rec[w/2][64*(w%2)+:64] != e.words[w]) begin
              fail($sformatf(
                   "record of channel %0d word %0d: %h, model %h",
                   e.channel,
                   w,
                   rec[w/2][64*(w%2)+:64],
                   e.words[w]
                   ));
            end
          end
          header = rec[0];
          count  = int'(header.flags.reserved[7:0]);
          period = int'(rec[1][100:96]);
          if (check_bits[e.channel]) begin
            for (int j = 0; j < count; j++) begin
              longint bit_edge;
              int truth;
              bit_edge = longint'(header.index) + longint'(j * period * synth_samples(e.channel));
              truth = synth_bit(e.channel, bit_edge);
              if (truth < 0)
                fail($sformatf(
                     "channel %0d: bit bit_edge %0d is no data-bit bit_edge", e.channel, bit_edge));
              if (truth != int'(rec[1][j])) begin
                fail($sformatf(
                     "channel %0d: bit at %0d is %0d, generated %0d",
                     e.channel,
                     bit_edge,
                     rec[1][j],
                     truth
                     ));
              end
              bit_checks++;
            end
          end
          records_seen++;
          checks++;
        end
      end
    end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================

  int gap_percent = 20;

  function automatic int flags_word(dump_t d);
    return {
      16'b0,
      d.flags.band_gen,
      3'b0,
      d.flags.blanked,
      d.flags.overrun,
      d.flags.overflow,
      d.flags.gap,
      d.flags.valid
    };
  endfunction

  // Offers a dump and holds it until it is taken. The model sees it in acceptance order.
  task automatic send(input dump_t d);
    expect_t e;
    int acc[4];
    longint words[8];
    int waited;
    if (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
      dump_valid = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    dump = d;
    dump_valid = 1'b1;
    waited = 0;
    while (!dump_ready) begin
      @(negedge clk);
      if (++waited > 1000) fail("dump not taken");
    end
    acc[0] = d.acc[TapPrompt].i;
    acc[1] = d.acc[TapPrompt].q;
    acc[2] = d.acc[TapNoise].i;
    acc[3] = d.acc[TapNoise].q;
    lock_dpi_process(int'(d.channel), int'(d.generation), longint'(d.index), int'(d.code_epoch),
                     flags_word(d), acc, e.result, words);
    e.channel = int'(d.channel);
    e.generation = int'(d.generation);
    e.accepted = longint'(cycle) + 1;
    expected.push_back(e);
    if (e.result[8] != 0) begin
      record_expect_t r;
      r.channel = e.channel;
      r.words   = words;
      expected_records.push_back(r);
    end
    @(negedge clk);
    dump_valid = 1'b0;
  endtask

  function automatic dump_t make_dump(int channel, int acc[4], longint index, int code_epoch);
    dump_t d;
    d = '0;
    d.channel = channel_t'(channel);
    d.generation = channel_gen_t'(generation[channel]);
    d.mode = chan_mode_e'($urandom_range(0, 2));
    d.index = sample_index_t'(index);
    d.code_epoch = 32'(code_epoch);
    d.dump_count = $urandom;
    d.flags.valid = 1'b1;
    d.flags.band_gen = band_gen_t'(channel >= 36 ? 3 : 1);
    for (int t = 0; t < Taps; t++) begin
      d.acc[t].i = $urandom;
      d.acc[t].q = $urandom;
    end
    d.acc[TapPrompt].i = acc[0];
    d.acc[TapPrompt].q = acc[1];
    d.acc[TapNoise].i  = acc[2];
    d.acc[TapNoise].q  = acc[3];
    return d;
  endfunction

  task automatic send_synth(input int channel);
    int acc[4];
    longint index;
    int code_epoch;
    dump_t d;
    synth_next(channel, acc, index, code_epoch);
    d = make_dump(channel, acc, index, code_epoch);
    // an occasional damaged dump, which only changes the record flags
    if ($urandom_range(0, 999) == 0) begin
      d.flags.valid = 1'b0;
      d.flags.gap   = 1'b1;
    end
    send(d);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    dump_valid = 1'b0;
    while (expected.size() > 0 || expected_records.size() > 0) begin
      @(negedge clk);
      if (++waited > 5000)
        fail($sformatf(
             "%0d results and %0d records never came", expected.size(), expected_records.size()));
    end
  endtask

  task automatic wr(input logic [31:0] offset, input logic [31:0] data,
                    input axi_resp_e resp = RespOkay);
    u_host.write(Base + offset, data, resp);
    checks++;
  endtask

  task automatic rd_check(input logic [31:0] offset, input logic [31:0] data,
                          input logic [31:0] mask = '1);
    u_host.read_check(Base + offset, data, mask);
    checks++;
  endtask

  task automatic set_channel(input int channel, input int period, input int window);
    wr(RegChanCfg + 4 * channel, 32'(window) << 8 | 32'(period));
    lock_dpi_channel(channel, period, window);
  endtask

  task automatic set_sync(input int minimum, input int margin, input int slip_shift,
                          input int record_bits);
    int values[6];
    wr(RegSyncCtrl, 32'(slip_shift) << 16 | 32'(margin) << 8 | 32'(minimum));
    wr(RegRecordBits, 32'(record_bits));
    values = '{32'h4000, 32'h1a00, minimum, margin, slip_shift, record_bits};
    lock_dpi_cfg(values);
  endtask

  task automatic check_flags();
    for (int w = 0; w < 3; w++) begin
      rd_check(RegLossStatus + 4 * w, map_word(loss_flag, w));
      rd_check(RegSyncStatus + 4 * w, map_word(sync_flag, w));
      rd_check(RegSlipStatus + 4 * w, map_word(slip_flag, w));
    end
  endtask

  function automatic logic [31:0] map_word(input bit bits[Channels], input int word);
    logic [31:0] value;
    value = '0;
    for (int b = 0; b < 32; b++) begin
      if (32 * word + b < Channels) value[b] = bits[32*word+b];
    end
    return value;
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  int fast_channels[$];
  int slow_channels[$];
  int slow_dumps[Channels];

  initial begin
    automatic real levels[Levels] = '{30.0, 35.0, 40.0, 45.0, 50.0};
    int slip_channel;
    bit lost[Channels];
    bit flag_map[Channels];

    $urandom(21);
    lock_dpi_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    rd_check(RegId, 32'h4E4C434B);

    // C/N0 FROM 30 TO 50 DB-HZ, BIT SYNC AND BITS
    // Channels 0 to 14 integrate 1 ms with a window of 4,096 dumps, bit period 20; channels 15 to 29
    // integrate 20 ms aligned to the bits with a window of 512 dumps, bit period 1.
    for (int s = 0; s < Sets; s++) begin
      for (int l = 0; l < Levels; l++) begin
        int fast;
        int slow;
        fast = 5 * s + l;
        slow = 15 + 5 * s + l;
        synth_setup(fast, levels[l], 1, 1, 64'd48_000_000 + 64'(fast) * 512, (3 + 7 * fast) % 20,
                    0.08 * (l - 2), 64'(101 + fast));
        synth_setup(slow, levels[l], 20, 1, 64'd96_000_000 + 64'(slow) * 512, 0, -0.06 * (l - 2),
                    64'(101 + slow));
        set_channel(fast, 20, FastWindow);
        set_channel(slow, 1, SlowWindow);
        fast_channels.push_back(fast);
        slow_channels.push_back(slow);
        cn0_set[fast] = levels[l];
        cn0_set[slow] = levels[l];
        check_cn0[fast] = 1'b1;
        check_cn0[slow] = 1'b1;
        check_bits[fast] = 1'b1;
        check_bits[slow] = 1'b1;
        expect_locked[fast] = 1'b1;
        expect_locked[slow] = 1'b1;
      end
    end
    set_sync(24, 12, 1, 32);

    slip_channel = 8;  // 45 dB-Hz, 1 ms
    for (int round = 0; round <= Windows * (1 << FastWindow); round++) begin
      foreach (fast_channels[i]) send_synth(fast_channels[i]);
      if (round % 4 == 0) begin
        foreach (slow_channels[i]) begin
          if (slow_dumps[slow_channels[i]] <= Windows * (1 << SlowWindow)) begin
            send_synth(slow_channels[i]);
            slow_dumps[slow_channels[i]]++;
          end
        end
      end
      // a half-cycle slip in the middle of a bit; the bits after it are inverted
      if (round == 3001) begin
        synth_slip(slip_channel);
        check_bits[slip_channel] = 1'b0;
      end
    end
    drain();
    $display(
        "lock_unit: %0d window results, %0d C/N0 checks, worst error %.3f dB, %0d bits checked",
        window_results, cn0_checks, worst_error, bit_checks);
    if (cn0_checks < 2 * Sets * Levels * Windows)
      fail($sformatf("only %0d C/N0 checks", cn0_checks));
    if (bit_checks < 1000) fail($sformatf("only %0d bits checked", bit_checks));

    if (slips_seen == 0 || !slip_flag[slip_channel]) fail("the half-cycle slip was not flagged");
    for (int l = 0; l < Levels; l++) begin
      $display("lock_unit: slips flagged at %.0f dB-Hz, 1 ms: %0d %0d %0d, 20 ms: %0d %0d %0d",
               levels[l], slip_count[l], slip_count[5+l], slip_count[10+l], slip_count[15+l],
               slip_count[20+l], slip_count[25+l]);
    end

    // estimates, status and sticky flags over the bus
    for (int c = 0; c < 30; c++) begin
      rd_check(RegChanEstimate + 4 * c, {16'(last_pli[c]), 16'(last_cn0[c])});
      rd_check(RegChanStatus + 4 * c, {8'b0, 8'(generation[c]), 8'(Windows), 8'h7}, 32'hffff_ff07);
      flag_map[c] = 1'b1;
    end
    check_flags();
    for (int w = 0; w < 3; w++) begin
      rd_check(RegLocked + 4 * w, map_word(flag_map, w));
      rd_check(RegSynced + 4 * w, map_word(flag_map, w));
    end
    if (locked != Channels'({30{1'b1}})) fail($sformatf("locked_o %h", locked));

    // SLIP INTERRUPT
    wr(RegSlipEnable, 32'h1 << slip_channel);
    @(negedge clk);
    if (!irq) fail("slip interrupt not raised");
    wr(RegSlipStatus, 32'hffff_ffff);
    wr(RegSlipStatus + 4, 32'hffff_ffff);
    wr(RegSlipStatus + 8, 32'hff);
    for (int c = 0; c < Channels; c++) slip_flag[c] = 1'b0;
    @(negedge clk);
    if (irq) fail("slip interrupt stays after its clear");

    // LOSS OF LOCK
    // The signal leaves five channels of each integration, and each must lose lock in the first
    // window that holds none of it. A restart of channel 13 begins a new track.
    wr(RegLossEnable, 32'h1 << 2);
    foreach (lost[c]) lost[c] = 1'b0;
    for (int l = 0; l < Levels; l++) begin
      synth_signal(l, 0);
      synth_signal(15 + l, 0);
      lost[l] = 1'b1;
      lost[15+l] = 1'b1;
      signal_gone[l] = 1'b1;
      signal_gone[15+l] = 1'b1;
      check_cn0[l] = 1'b0;
      check_cn0[15+l] = 1'b0;
      check_bits[l] = 1'b0;
      check_bits[15+l] = 1'b0;
      expect_locked[l] = 1'b0;
      expect_locked[15+l] = 1'b0;
    end
    generation[13]++;
    for (int round = 0; round < 2 * (1 << FastWindow) + 1; round++) begin
      for (int c = 0; c < Levels; c++) send_synth(c);
      send_synth(13);
      if (round % 4 == 0) begin
        for (int c = 15; c < 15 + Levels; c++) begin
          if (round / 4 <= 2 * (1 << SlowWindow)) send_synth(c);
        end
      end
    end
    drain();
    for (int c = 0; c < 30; c++) begin
      if (lost[c] && (model_locked[c] || !loss_flag[c]))
        fail($sformatf("channel %0d kept lock", c));
      if (!lost[c] && loss_flag[c]) fail($sformatf("channel %0d lost lock", c));
    end
    if (!model_locked[13]) fail("restarted channel 13 did not lock again");
    for (int c = 0; c < 30; c++) begin
      if (lost[c] && gone_windows[c] != 2) begin
        fail($sformatf("channel %0d: %0d windows without signal", c, gone_windows[c]));
      end
      signal_gone[c] = 1'b0;
    end
    check_flags();
    rd_check(RegChanStatus + 4 * 13, {8'b0, 8'(generation[13]), 8'd2, 8'h7}, 32'hffff_ff07);
    if (locked[4:0] != 5'b0 || locked[19:15] != 5'b0 || !locked[13])
      fail("locked_o after the loss");
    if (!irq) fail("loss interrupt of channel 2 not raised");
    wr(RegLossStatus, 32'h1 << 2);
    loss_flag[2] = 1'b0;
    @(negedge clk);
    if (irq) fail("loss interrupt stays after its clear");
    check_flags();

    // BACK-TO-BACK DUMPS OF ONE CHANNEL
    // Random picks among three channels put dumps of one channel one and two cycles apart, so both
    // bypass paths of the state RAM are taken.
    gap_percent = 0;
    for (int k = 0; k < 3000; k++) begin
      int pick;
      pick = 5 + $urandom_range(0, 2);
      send_synth(pick);
    end
    gap_percent = 20;
    drain();
    if (bypass_write == 0 || bypass_late == 0) begin
      fail($sformatf("bypass paths taken %0d and %0d times", bypass_write, bypass_late));
    end
    $display("lock_unit: state from the write stage %0d times, from the stage after it %0d times",
             bypass_write, bypass_late);

    // 72 CHANNELS DUMPING IN ONE MILLISECOND
    // Every channel is made to produce a record at every dump (bit period 1, one bit per record,
    // sync at the first sign change), then all 72 dump back to back. Ready must stay high.
    set_sync(1, 1, 1, 1);
    for (int c = 0; c < Channels; c++) begin
      check_cn0[c] = 1'b0;
      check_bits[c] = 1'b0;
      expect_locked[c] = 1'b0;
      set_channel(c, 1, 0);
      generation[c] += 2;
    end
    for (int step = 0; step < 3; step++) begin
      for (int c = 0; c < Channels; c++) begin
        int acc[4];
        acc = '{(step == 1) ? -40000 : 40000, 100, 30, -30};
        send(make_dump(c, acc, 64'd500_000 + 64'(step) * 48_000, step));
      end
    end
    drain();
    gap_percent  = 0;
    take_percent = 50;
    for (int burst = 0; burst < 4; burst++) begin
      int low;
      low = 0;
      fork
        begin
          for (int c = 0; c < Channels; c++) begin
            int acc[4];
            acc = '{($urandom_range(0, 1) != 0) ? -40000 : 40000, 100, 30, -30};
            send(make_dump(c, acc, 64'd700_000 + 64'(burst) * 48_000, 10 + burst));
          end
        end
        begin
          repeat (Channels + 2) begin
            @(negedge clk);
            if (dump_valid && !dump_ready) low++;
          end
        end
      join
      if (low != 0) fail($sformatf("dump_ready low %0d cycles in a burst of 72 dumps", low));
      drain();
    end

    // Beyond the bound: dumps without pause and a record port that takes one record every fourth
    // cycle. Ready may drop, and rises in the cycle after a record is taken.
    take_every = 4;
    fork
      begin
        for (int k = 0; k < 400; k++) begin
          int acc[4];
          int c;
          c   = k % Channels;
          acc = '{($urandom_range(0, 1) != 0) ? -40000 : 40000, 100, 30, -30};
          send(make_dump(c, acc, 64'd900_000 + 64'(k / Channels) * 48_000, 20));
        end
      end
      begin
        int run;
        run = 0;
        repeat (1600) begin
          @(negedge clk);
          if (!dump_ready && rst_n) begin
            run++;
            if (run > longest_low) longest_low = run;
            if (run > 4)
              fail($sformatf("dump_ready low %0d cycles with a record taken every 4", run));
          end else begin
            run = 0;
          end
        end
      end
    join
    take_every = 0;
    drain();
    if (longest_low == 0) fail("ready never dropped with the record port slowed");
    $display("lock_unit: records taken every 4 cycles, longest run of ready low %0d cycles",
             longest_low);

    // RESET IN MID-TRAFFIC
    // Dumps and records are in flight when the reset comes. Nothing is offered or accepted in
    // reset, and a register read and a dump raised in the first cycle after it are served.
    take_percent = 30;
    fork
      begin
        for (int k = 0; k < 60; k++) begin
          int acc[4];
          acc = '{($urandom_range(0, 1) != 0) ? -40000 : 40000, 100, 30, -30};
          send(make_dump(k, acc, 64'd1_100_000, 30));
        end
      end
      begin
        repeat (40) @(negedge clk);
      end
    join_any
    disable fork;
    #0.3 rst_n = 1'b0;
    manual = 1;
    manual_req = '0;
    u_host.busy = 0;
    u_host.req_o = '0;
    dump_valid = 1'b0;
    expected.delete();
    expected_records.delete();
    repeat (3) begin
      @(negedge clk);
      if (dump_ready || rec_valid || axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.ar_ready ||
          axil_rsp.b_valid || axil_rsp.r_valid || irq || locked != '0) begin
        fail("outputs active in reset");
      end
      checks++;
    end
    lock_dpi_reset();
    for (int c = 0; c < Channels; c++) begin
      model_locked[c] = 1'b0;
      loss_flag[c] = 1'b0;
      sync_flag[c] = 1'b0;
      slip_flag[c] = 1'b0;
      check_cn0[c] = 1'b0;
      check_bits[c] = 1'b0;
      expect_locked[c] = 1'b0;
    end
    manual_req.ar_addr = Base + RegChanCfg + 4 * 7;
    manual_req.ar_valid = 1'b1;
    manual_req.r_ready = 1'b1;
    dump = make_dump(7, '{1000, 2000, 3000, 4000}, 64'd48_000, 1);
    dump_valid = 1'b1;
    rst_n = 1'b1;
    begin
      int waited;
      bit read_done;
      bit dump_done;
      bit address_taken;
      waited = 0;
      address_taken = 0;
      read_done = 0;
      dump_done = 0;
      // A handshake seen at a falling edge completes at the next rising edge, so the request is
      // dropped at the falling edge after it.
      while (!(read_done && dump_done && !manual_req.r_ready && !dump_valid)) begin
        @(negedge clk);
        if (++waited > 30) fail("access after reset not served");
        if (read_done) manual_req.r_ready = 1'b0;
        if (dump_done) dump_valid = 1'b0;
        if (address_taken) manual_req.ar_valid = 1'b0;
        if (manual_req.ar_valid && axil_rsp.ar_ready) address_taken = 1;
        if (!read_done && axil_rsp.r_valid) begin
          if (axil_rsp.r_data != 32'h0000_0C14 || axil_rsp.r_resp != RespOkay) begin
            fail($sformatf("read after reset: %h", axil_rsp.r_data));
          end
          read_done = 1;
        end
        if (!dump_done && dump_valid && dump_ready) begin
          expect_t e;
          int acc[4];
          longint words[8];
          acc = '{1000, 2000, 3000, 4000};
          lock_dpi_process(7, int'(dump.generation), longint'(dump.index), int'(dump.code_epoch),
                           flags_word(dump), acc, e.result, words);
          e.channel = 7;
          e.generation = int'(dump.generation);
          e.accepted = longint'(cycle) + 1;
          expected.push_back(e);
          dump_done = 1;
        end
      end
    end
    manual = 0;
    checks++;
    drain();
    // a short run after the reset, against a reset model
    for (int c = 0; c < 4; c++) begin
      synth_setup(c, 45.0, 1, 1, 64'd10_000_000, 5, 0.0, 64'(900 + c));
      set_channel(c, 20, 4);
    end
    for (int k = 0; k < 200; k++) begin
      for (int c = 0; c < 4; c++) send_synth(c);
    end
    drain();

    $display(
        "lock_unit: %0d window results, %0d records, %0d syncs, %0d slips, %0d losses, %0d checks, %0d cycles",
        window_results, records_seen, syncs_seen, slips_seen, losses_seen, checks, cycle);
    $display("PASS");
    $finish;
  end

endmodule
