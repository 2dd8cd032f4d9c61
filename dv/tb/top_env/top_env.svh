
`ifdef NEN_GATE
  localparam nen_cfg_t CFG = NEN_CFG_SMALL;  // the configuration of the gate-level netlist
`else
  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
`endif
  localparam int unsigned Bands = 2;
  localparam int unsigned Channels = nen_channels(CFG);
  localparam int unsigned BandChannels = Channels / Bands;
  localparam int unsigned LaneContexts = CFG.contexts_per_lane;
  localparam int unsigned IrqLines = 8;  // wider than the port, so more lines connect unchanged
  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;
  localparam real CorePeriodPs = 2604.1667;
  localparam real TbHalfPeriod = 1302.083;
  localparam longint unsigned TbWatchdogCycles = 4_000_000;  // each scenario sets its own

  `include "dv/common/nen_top_regs.svh"

  // host memory
  localparam logic [63:0] RingBase[4] = '{
      64'h0000_0040_0010_0000,
      64'h0000_0040_0800_0000,
      64'h0000_0040_0C00_0000,
      64'h0000_0040_0E00_0000
  };

  // ==========================================================================
  // CLOCKS, RESET AND DUT
  // ==========================================================================
  `include "dv/common/nen_tb_base.svh"

  longint run_cycle;  // cycles since the last core reset ended, cycle 0 the first with rst_n high

  always @(posedge clk) run_cycle <= rst_n ? run_cycle + 1 : -1;

  logic [Bands-1:0] sample_clk;
  logic [Bands-1:0] sample_rst_n;
  logic [Bands-1:0] rf_valid;
  sample_t rf_sample[Bands];
  logic [Bands-1:0][SampleRailWidth-1:0] rf_i;
  logic [Bands-1:0][SampleRailWidth-1:0] rf_q;

  nen_rf_driver #(
      .SEED(3)
  ) u_rf0 (
      .clk_o   (sample_clk[0]),
      .rst_no  (sample_rst_n[0]),
      .valid_o (rf_valid[0]),
      .sample_o(rf_sample[0])
  );

  nen_rf_driver #(
      .SEED(4)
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
  logic      [              3:0] event_pins = '0;
  logic                          pps;
  logic      [PpsErrorWidth-1:0] pps_error;
  logic      [     IrqLines-1:0] irq;

  nen_axil_host #(
      .SEED(7)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  nen_axi_mem #(
      .SEED(8)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off WIDTHEXPAND */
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
      .event_i      (event_pins),
      .pps_o        (pps),
      .pps_error_o  (pps_error),
      .irq_o        (irq)
  );
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  int unsigned checks;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction

  // A failed soft check is counted and the run goes on, so one run reports every difference. A
  // scenario that uses it fails at its end if any was counted.
  int unsigned soft_failures;

  function automatic void soft_check(bit ok, string what);
    checks++;
    if (!ok) begin
      soft_failures++;
      if (soft_failures <= 40) $display("[cycle %0d] FAILED: %s", cycle, what);
    end
  endfunction

  function automatic void check_soft_failures();
    check(soft_failures == 0, $sformatf("%0d comparisons failed", soft_failures));
  endfunction

  // No port accepts a transfer while the core is in reset.
  always @(negedge clk) begin
    if (!rst_n) begin
      check(!axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready && !axil_rsp.b_valid &&
            !axil_rsp.r_valid, "AXI4-Lite ready or valid high in reset");
      check(!axi_req.aw_valid && !axi_req.w_valid && !axi_req.b_ready,
            "AXI4 valid or ready high in reset");
    end
  end

  `include "dv/common/nen_top_host.svh"

  // ENTRY TIMER PROBE
  bind nen_time_entry nen_top_entry_probe u_entry_probe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i)
  );

  // newest index that the RF model of band b has handed over
  function automatic longint newest(int b);
    return ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
  endfunction

  // core cycle whose rising edge came at time t
  function automatic longint cycle_of(realtime t);
    return longint'($floor(t / (2.0 * TbHalfPeriod)));
  endfunction

  task automatic wait_band_index(int b, longint index);
    if (b == 0) while (u_rf0.index < index) @(posedge clk);
    else while (u_rf1.index < index) @(posedge clk);
  endtask

  // ==========================================================================
  // CHANNELS
  // ==========================================================================
  typedef struct {
    int          channel;
    int          band;
    chan_cfg_t   cfg;
    loop_coef_t  coef;
    int          generation;
    chandle      model;
    longint      model_end;   // model has run to this sample
    longint      complete;    // model dumps before this index must be in host memory
    longint      stop_index;  // model not run past this index
    dump_t       hw[$];
    dump_t       want[$];
    int unsigned matched;
    bit          resync;      // model dumps may be absent until the next one in host memory
    int unsigned skipped;     // model dumps absent from host memory
    longint      dump_index[$];  // index of every dump matched
  } chan_t;

  chan_t chans[$];
  int track_of[int];  // channel * 256 + generation to its entry in chans
  chandle fe_model[Bands];
  chandle ring_model[Bands];
  chandle loop_model;
  fe_cfg_t fe_cfg[Bands];

  `include "dv/common/nen_top_chan.svh"

  // Scenarios name channels of NEN_CFG_DEFAULT (36 per band, 12 per lane). A channel keeps its
  // band and is folded onto the lanes and contexts of the configuration built, so the default
  // build runs the named channels unchanged.
  function automatic int fold_channel(int channel);
    int band = channel / 36;
    int lane = (channel % 36) / 12;
    int slot = channel % 12;
    return band * int'(BandChannels) + (lane % int'(CFG.lanes_per_band)) * int'(LaneContexts) +
        slot % int'(LaneContexts);
  endfunction

  // A named channel, folded, at the end of a list that does not hold it yet
  function automatic void add_folded(ref int folded[$], input int channel);
    int found[$] = folded.find_first_index(x) with (x == fold_channel(channel));
    if (found.size() == 0) folded.push_back(fold_channel(channel));
  endfunction

  // Start a track in hardware and in the model. Returns its entry in chans.
  task automatic start_track(int channel, chan_cfg_t cfg, output int k);
    chan_t c;
    int generation;
    c.channel = channel;
    c.band = channel / BandChannels;
    c.cfg = cfg;
    c.model_end = longint'(cfg.start_block) * 512;
    c.complete = 64'h7fff_ffff_ffff_ffff;
    c.stop_index = 64'h7fff_ffff_ffff_ffff;
    c.matched = 0;
    c.resync = 1'b0;
    c.skipped = 0;
    c.coef = make_coef((c.band == 0) ? 1575.42e6 : 1176.45e6, 1.0e-3);
    write_coef(channel, c.coef);
    stage_channel(cfg);
    commit_channel(channel, CommitStart, generation);
    c.generation = generation;
    c.model = nen_model_chan_new(channel);
    check(model_chan_start(c.model, cfg) == 0, "model start");
    nen_model_chan_set_generation(c.model, generation);
    model_loop_coef(loop_model, channel, c.coef);
    nen_model_loop_commit(loop_model, channel, generation);
    k = chans.size();
    track_of[channel*256+generation] = k;
    chans.push_back(c);
  endtask

  // Stop a track. Where it stops depends on timing, so the model runs three blocks past the
  // published block, and only dumps closing two blocks before it must be in host memory.
  task automatic stop_track(int k);
    int generation;
    longint block;
    published(chans[k].band, block);
    commit_channel(chans[k].channel, CommitStop, generation);
    chans[k].complete = (block - 2) * 512;
    chans[k].stop_index = (block + 3) * 512;
  endtask

  // ==========================================================================
  // MODEL
  // ==========================================================================
  longint fed[Bands];  // next index to give the front-end model
  int band_gen[Bands];

  function automatic byte unsigned rf_byte(int b, longint k);
    return (b == 0) ? u_rf0.sample_at(k) : u_rf1.sample_at(k);
  endfunction

  function automatic void model_init();
    for (int b = 0; b < Bands; b++) begin
      fe_model[b]   = nen_model_fe_new();
      ring_model[b] = nen_model_ring_new();
      model_fe_commit(fe_model[b], fe_cfg[b]);
    end
    loop_model = nen_model_loop_new();
  endfunction

  // The front-end model takes the same entries as the hardware, from the first one it popped.
  function automatic void feed(int b, longint upto);
    while (fed[b] < upto) begin
      byte unsigned s = rf_byte(b, fed[b]);
      void'(nen_model_fe_feed(
          fe_model[b], ring_model[b], fed[b], 1, int'(signed'(s[3:0])), int'(signed'(s[7:4]))
      ));
      fed[b]++;
    end
  endfunction

  // Run a channel model on ring to upto, closing its scalar and hybrid loops with loop. Returns
  // its dumps in want.
  function automatic void run_closed(chandle model, chandle ring, chandle loop, longint upto,
                                     output dump_t want[$], input string what);
    dump_t d;
    loop_update_t u;
    int r;
    want.delete();
    forever begin
      r = nen_model_chan_run(model, ring, upto);
      check(r >= 0, $sformatf("%s: model run failed", what));
      while (model_dump_pop(
          model, d
      )) begin
        want.push_back(d);
        if (d.mode != ModeVector) begin
          check(model_loop_dump(loop, d, u) == 1, $sformatf("%s: no model update", what));
          void'(nen_model_chan_update(
              model,
              int'(u.generation),
              int'(u.carr_correction),
              longint'(signed'(u.code_correction))
          ));
        end
      end
      if (r != RunWait) break;
    end
  endfunction

  // Run one track's model to upto.
  function automatic void model_run(int k, longint upto);
    dump_t want[$];
    if (upto > chans[k].stop_index) upto = chans[k].stop_index;
    if (upto <= chans[k].model_end) return;
    run_closed(chans[k].model, ring_model[chans[k].band], loop_model, upto, want,
               $sformatf("channel %0d", chans[k].channel));
    foreach (want[j]) chans[k].want.push_back(want[j]);
    chans[k].model_end = upto;
  endfunction

  // Flags of a dump as the lock reference takes them
  function automatic int lock_flags(dump_t d);
    return 32'({
      d.flags.band_gen, 3'b0, d.flags.blanked, d.flags.overrun, d.flags.overflow, d.flags.gap, d.flags.valid
    });
  endfunction

  // One dump into the lock reference. Returns its outcome word, with the PLI and the words of a
  // data-bit record.
  function automatic int lock_reference_dump(chandle lock, int channel, dump_t d, int flags,
                                             output int pli, output longint words[4]);
    return nen_model_lock_dpi::nen_model_lock_dump(
        lock,
        channel,
        int'(d.generation),
        longint'(d.index),
        int'(d.code_epoch),
        flags,
        int'(d.acc[TapPrompt].i),
        int'(d.acc[TapPrompt].q),
        int'(d.acc[TapNoise].i),
        int'(d.acc[TapNoise].q),
        pli,
        words[0],
        words[1],
        words[2],
        words[3]
    );
  endfunction

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  int unsigned ring_log2[4] = '{16, 16, 16, 16};
  longint ring_rd[4];  // host read offset
  int unsigned ring_seq[4];  // next expected sequence number
  int unsigned records_read[4];
  record_t event_records[$];

  function automatic dump_t decode_dump(record_t r);
    dump_t d = '0;
    logic [31:0] words[12];
    d.channel = channel_t'(r[0][15:8]);
    d.flags.valid = r[0][32];
    d.flags.gap = r[0][33];
    d.flags.overflow = r[0][34];
    d.flags.overrun = r[0][35];
    d.flags.blanked = r[0][36];
    d.mode = chan_mode_e'(r[0][38:37]);
    d.flags.band_gen = r[0][47:40];
    d.dump_count = DumpCountWidth'(r[0][55:48]);
    d.generation = r[0][63:56];
    d.index = r[0][127:64];
    for (int k = 0; k < 12; k++) words[k] = r[1+k/4][32*(k%4)+:32];
    for (int t = 0; t < Taps; t++) begin
      d.acc[t].i = words[2*t];
      d.acc[t].q = words[2*t+1];
    end
    return d;
  endfunction

  task automatic ring_setup(int r, int unsigned log2);
    logic [31:0] data;
    ring_log2[r] = log2;
    wr(ring_reg(r, RegRingBaseLo), RingBase[r][31:0]);
    wr(ring_reg(r, RegRingBaseHi), RingBase[r][63:32]);
    wr(ring_reg(r, RegRingSize), log2);
    wr(ring_reg(r, RegRingRdPtr), 32'h0);
    wr(ring_reg(r, RegRingCtrl), 32'h1);
    rd(ring_reg(r, RegRingStatus), data);
    check(data[1:0] == 2'd1, $sformatf("ring %0d status %h after enable", r, data));
    ring_rd[r] = 0;
    ring_seq[r] = 0;
  endtask

  function automatic void take_dump(record_t rec, longint offset);
    dump_t d = decode_dump(rec);
    int key = int'(d.channel) * 256 + int'(d.generation);
    check(rec[0][39] == (d.channel >= BandChannels), $sformatf("dump at %0d has band %0d", offset, rec[0][39]));
    check(track_of.exists(key), $sformatf(
          "dump of channel %0d generation %0d, which was never started", d.channel, d.generation));
    chans[track_of[key]].hw.push_back(d);
  endfunction

  // Read every published record of ring r and hand the read pointer back. Sequence numbers must
  // follow on, unless gaps are allowed (after a drop).
  task automatic read_ring(int r, bit allow_gaps = 1'b0);
    logic [31:0] wr_ptr;
    longint size = longint'(1) << ring_log2[r];
    rd(ring_reg(r, RegRingWrPtr), wr_ptr);
    check(wr_ptr % 64 == 0 && longint'(wr_ptr) < size, $sformatf(
          "ring %0d write pointer %h", r, wr_ptr));
    while (ring_rd[r] != longint'(wr_ptr)) begin
      record_t rec;
      logic [15:0] seq;
      for (int beat = 0; beat < RecordBeats; beat++)
      rec[beat] = u_mem.read_beat(RingBase[r] + ring_rd[r] + 16 * beat);
      seq = rec[0][31:16];
      if (allow_gaps) check(16'(seq - 16'(ring_seq[r])) < 16'h8000, $sformatf(
            "ring %0d record at %0d has sequence %0d, expected %0d or later", r, ring_rd[r], seq,
            ring_seq[r]));
      else
        check(seq == 16'(ring_seq[r]), $sformatf(
              "ring %0d record at %0d has sequence %0d, expected %0d", r, ring_rd[r], seq,
              ring_seq[r]));
      ring_seq[r] = int'(seq) + 1;
      if (rec[0][7:0] == 8'h01) begin
        check(r == 0, $sformatf("dump record in ring %0d", r));
        take_dump(rec, ring_rd[r]);
      end else if (rec[0][7:0] == 8'h04) begin
        check(r == 1, $sformatf("event record in ring %0d", r));
        event_records.push_back(rec);
      end else begin
        check(1'b0, $sformatf("ring %0d record at %0d has type %h", r, ring_rd[r], rec[0][7:0]));
      end
      records_read[r]++;
      ring_rd[r] = (ring_rd[r] + 64) % size;
    end
    wr(ring_reg(r, RegRingRdPtr), 32'(ring_rd[r]));
  endtask

  // Every dump record of ring 0 from its start, for a scenario whose ring never wraps: nothing
  // dropped, dump records only, sequence numbers from 0 and the band of each channel.
  task automatic read_dumps_from_start(output dump_t dumps[$]);
    logic [31:0] wr_ptr;
    logic [31:0] data;
    longint size = longint'(1) << ring_log2[0];
    dumps.delete();
    rd(RegRingWrPtr, wr_ptr);
    rd(RegRingDropped, data);
    check(data == 0, $sformatf("dump ring dropped %0d records", data));
    check(wr_ptr % 64 == 0 && wr_ptr <= size, $sformatf("dump ring write pointer %h", wr_ptr));
    for (longint offset = 0; offset < longint'(wr_ptr); offset += 64) begin
      record_t r;
      for (int beat = 0; beat < RecordBeats; beat++)
      r[beat] = u_mem.read_beat(RingBase[0] + offset + 16 * beat);
      check(r[0][7:0] == 8'h01, $sformatf("record at %0d has type %h", offset, r[0][7:0]));
      check(r[0][31:16] == 16'(records_read[0]), $sformatf(
            "record at %0d has sequence %0d, expected %0d", offset, r[0][31:16], records_read[0]));
      check(r[0][39] == (r[0][15:8] >= BandChannels), $sformatf(
            "record at %0d has band %0d", offset, r[0][39]));
      dumps.push_back(decode_dump(r));
      records_read[0]++;
    end
  endtask

  function automatic longint power(acc_pair_t a);
    return longint'(a.i) * longint'(a.i) + longint'(a.q) * longint'(a.q);
  endfunction

  function automatic void compare_dump(int k, dump_t got, dump_t want);
    string where = $sformatf("channel %0d gen %0d dump at %0d", chans[k].channel,
                             chans[k].generation, want.index);
    check(got.channel == want.channel && got.generation == want.generation &&
          got.mode == want.mode, $sformatf(
          "%s: gen %0d mode %0d, model gen %0d mode %0d",
          where, got.generation, got.mode, want.generation, want.mode));
    check(got.index == want.index && got.dump_count[7:0] == want.dump_count[7:0], $sformatf(
          "%s: index %0d count %0d, model index %0d count %0d", where, got.index,
          got.dump_count[7:0], want.index, want.dump_count[7:0]));
    check(got.flags == want.flags, $sformatf("%s: flags %p, model %p", where, got.flags,
                                             want.flags));
    for (int t = 0; t < Taps; t++) begin
      check(got.acc[t] == want.acc[t], $sformatf(
            "%s tap %0d: (%0d, %0d), model (%0d, %0d)", where, t, got.acc[t].i, got.acc[t].q,
            want.acc[t].i, want.acc[t].q));
    end
  endfunction

  // Compare host memory with the model in dump order. While a track resyncs after lost records,
  // model dumps older than the next one in host memory are skipped.
  function automatic void compare_track(int k);
    while (chans[k].hw.size() > 0 && chans[k].want.size() > 0) begin
      dump_t got = chans[k].hw[0];
      dump_t want = chans[k].want[0];
      if (chans[k].resync && got.index > want.index) begin
        chans[k].skipped++;
        void'(chans[k].want.pop_front());
        continue;
      end
      chans[k].resync = 1'b0;
      compare_dump(k, got, want);
      chans[k].dump_index.push_back(longint'(got.index));
      void'(chans[k].hw.pop_front());
      void'(chans[k].want.pop_front());
      chans[k].matched++;
    end
  endfunction

  // At the end: nothing left over in host memory, and every model dump that closed before the
  // track's complete index has been seen.
  function automatic void finish_track(int k);
    compare_track(k);
    check(chans[k].hw.size() == 0, $sformatf(
          "channel %0d gen %0d: %0d dumps in host memory beyond the model (first at %0d)",
          chans[k].channel, chans[k].generation, chans[k].hw.size(),
          chans[k].hw.size() ? chans[k].hw[0].index : 0));
    foreach (chans[k].want[j]) begin
      check(longint'(chans[k].want[j].index) >= chans[k].complete, $sformatf(
            "channel %0d gen %0d: model dump at %0d missing from host memory", chans[k].channel,
            chans[k].generation, chans[k].want[j].index));
    end
  endfunction

  // ==========================================================================
  // BRING-UP
  // ==========================================================================
  longint first_index[Bands];

  // Core out of reset with both bands still held, so the first entry of each band is index 0.
  // The reset ends in the time step of a rising edge, as in top_smoke.
  task automatic core_up();
    #1ps rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    repeat (200) @(posedge clk);
  endtask

  // Release both bands and learn the first index each front end popped.
  task automatic bands_up();
    logic [31:0] data;
    fork
      u_rf0.release_reset();
      u_rf1.release_reset();
    join
    repeat (2000) @(posedge clk);
    for (int b = 0; b < Bands; b++) begin
      rd(band_reg(b, RegFeDropped), data);
      first_index[b] = longint'(data);
      fed[b] = first_index[b];
      rd(band_reg(b, RegFeCfgIndexLo), data);
      check(longint'(data) == first_index[b], $sformatf(
            "band %0d: settings taken at %0d, first entry %0d", b, data, first_index[b]));
    end
  endtask

  // Front end and ring counters after a clean run of band b.
  task automatic check_band_clean(int b);
    logic [31:0] data;
    rd(band_reg(b, RegFeDropped), data);
    check(longint'(data) == first_index[b], $sformatf(
          "band %0d dropped %0d entries after its start", b, longint'(data) - first_index[b]));
    rd(band_reg(b, RegFeGaps), data);
    check(data == 0, $sformatf("band %0d: %0d gaps", b, data));
    rd(band_reg(b, RegFeOverflows), data);
    check(longint'(data) == first_index[b] % 512, $sformatf(
          "band %0d: %0d overflow samples, first index %0d", b, data, first_index[b]));
    rd(band_reg(b, RegRingOverruns), data);
    check(data == 0, $sformatf("band %0d: %0d ring overruns", b, data));
    rd(band_reg(b, RegFeRestarts), data);
    check(data[15:0] == 0, $sformatf("band %0d: %0d restarts", b, data[15:0]));
  endtask

  // Feed the models to the newest published block of each band and compare every track.
  task automatic model_catch_up();
    longint pub[Bands];
    for (int b = 0; b < Bands; b++) begin
      published(b, pub[b]);
      feed(b, (pub[b] + 1) * 512);
    end
    foreach (chans[k]) begin
      model_run(k, (pub[chans[k].band] + 1) * 512);
      compare_track(k);
    end
  endtask

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================
  int unsigned rand_state = 32'h2468ace1;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + next_random() % (high - low + 1);
  endfunction

  // Vector track on a C/A code with random NCO settings, not on the signal.
  function automatic chan_cfg_t random_vector_cfg(longint start_block);
    chan_cfg_t cfg = '0;
    int prns[6] = '{1, 2, 3, 5, 12, 7};
    cfg.code = ca_code(ca_taps(prns[pick(0, 5)]));
    default_taps(cfg);
    cfg.mode = ModeVector;
    cfg.int_periods = IntPeriodsWidth'(pick(1, 2));
    cfg.first_dump_epoch = 32'(pick(1, 2));
    cfg.carr_step = CarrPhaseWidth'(int'(pick(0, 900_000)) - 450_000);
    cfg.carr_phase = next_random();
    cfg.code_step = CodeFracWidth'(longint'((ChipRate / SampleRate) * 281474976710656.0) +
                                   longint'(pick(0, 1_000_000_000)) - 500_000_000);
    cfg.code_chip = CodeChipWidth'(pick(0, 1022));
    cfg.code_frac = {16'(next_random()), 32'(next_random())};
    cfg.start_block = block_num_t'(start_block);
    cfg.code_state = model_start_state(cfg);
    return cfg;
  endfunction

  // Beat of a record from the C epoch model, two 64-bit words.
  function automatic logic [127:0] model_beat(chandle h, int record, int beat);
    return {
      64'(nen_model_epoch_dpi::nen_model_epoch_word(h, record, 2 * beat + 1)),
      64'(nen_model_epoch_dpi::nen_model_epoch_word(h, record, 2 * beat))
    };
  endfunction

  // ==========================================================================
  // COMMON SETUPS
  // ==========================================================================
  // Both bands carry the 127-chip code (band 0 at L1, band 1 at L5), so every channel dumps
  // every 124 us of one code period per integration.
  task automatic short_code_bands(real ppm0, real ppm1, int seed);
    string args;
    u_rf0.set_ppm(ppm0);
    u_rf1.set_ppm(ppm1);
    args = $sformatf("--seed %0d --ppm %f --mem cn0=54,dopp=700,code=20.2,carrier=1575.42e6,ppb=1,chips=%s",
                     seed, ppm0, short_chips());
    check(u_rf0.use_generator(args) == 0, "band 0 generator");
    args = $sformatf("--seed %0d --ppm %f --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=%s",
                     seed + 1, ppm1, short_chips());
    check(u_rf1.use_generator(args) == 0, "band 1 generator");
    for (int b = 0; b < Bands; b++) begin
      fe_cfg[b] = '0;
      fe_cfg[b].gain = 8'd32;
    end
    fe_cfg[0].dc_enable = 1'b1;
    fe_cfg[0].dc_shift = 5'd12;
  endtask

  function automatic chan_cfg_t short_cfg(int b, chan_mode_e mode, int periods, longint start_block,
                                          longint generator_base = 0);
    real ppm = (b == 0) ? u_rf0.ppm : u_rf1.ppm;
    chandle generator = (b == 0) ? u_rf0.generator : u_rf1.generator;
    return truth_cfg(generator, 0, ppm, (b == 0) ? 1575.42e6 : 1176.45e6,
                     (b == 0) ? 700.0 : -900.0, short_code(), mode, periods, start_block,
                     generator_base);
  endfunction

  // Read the dump ring and compare with the model every period cycles until band 0 reaches
  // index upto.
  task automatic run_and_compare(longint upto, int unsigned period = 20_000);
    while (u_rf0.index < upto) begin
      repeat (period) @(posedge clk);
      read_ring(0);
      model_catch_up();
    end
  endtask

  // Every track that has not been stopped must have dumps up to four blocks before the end.
  task automatic finish_all();
    longint pub[Bands];
    read_ring(0);
    model_catch_up();
    for (int b = 0; b < Bands; b++) published(b, pub[b]);
    foreach (chans[k]) begin
      if (chans[k].complete > (pub[chans[k].band] - 4) * 512)
        chans[k].complete = (pub[chans[k].band] - 4) * 512;
      finish_track(k);
    end
  endtask
