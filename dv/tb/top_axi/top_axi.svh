// Record master under random AW, W and B stalls with every record checked against the model,
// then an error response that halts the dump ring while the measurement ring carries on.

  task automatic run_axi();
    int k;
    logic [31:0] data;
    logic [31:0] wr_ptr;
    int unsigned bursts_before;
    int unsigned dropped;
    int unsigned next_seq;
    int unsigned published_records;
    int unsigned skipped;
    longint stall_end;
    int unsigned error_burst;
    logic [63:0] error_addr;

    watchdog_cycles = 5_000_000;
    short_code_bands(100.0, -100.0, 41);
    model_init();
    core_up();
    for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
    ring_setup(0, 18);
    ring_setup(1, 12);
    wr(RegIntEnable, 32'((1 << (IntRingHalt + 0)) | (1 << (IntRingDrop + 0))));
    wr(RegEventCtrl, {16'b0, 8'b0, 4'b0, 4'b0001});

    // two channels on every lane, one integration per code period on most of them
    for (int lane = 0; lane < 6; lane++) begin
      int b = lane / 3;
      start_track(12 * lane + 1, short_cfg(b, ModeVector, 1, 4), k);
      start_track(12 * lane + 7, short_cfg(b, (lane % 2) ? ModeScalar : ModeVector, 2, 4), k);
    end
    bands_up();

    // random stalls on every channel of the record master
    u_mem.aw_ready_permille = 250;
    u_mem.w_ready_permille = 350;
    u_mem.b_delay_max = 60;
    $display("[cycle %0d] stalls on", cycle);
    stall_end = u_rf0.index + 60_000;
    run_and_compare(stall_end);
    rd(ring_reg(0, RegRingDropped), data);
    check(data == 0, $sformatf("%0d records dropped under stalls", data));
    rd(RegIntStatus, data);
    check(data[IntRingDrop] == 1'b0 && data[IntRingHalt] == 1'b0, $sformatf(
          "ring interrupts %h under stalls", data[15:4]));
    foreach (chans[j]) begin
      check(chans[j].matched >= 4, $sformatf("channel %0d: only %0d dumps under stalls",
                                            chans[j].channel, chans[j].matched));
    end
    $display("[cycle %0d] %0d records under stalls, %0d bursts", cycle, records_read[0],
             u_mem.bursts_done);

    // A SLVERR on a burst a few bursts from now halts ring 0 with its status and interrupt.
    bursts_before = u_mem.bursts_accepted;
    error_burst = bursts_before + 6;
    u_mem.inject_error(error_burst, RespSlverr);
    while (u_mem.error_responses == 0) @(posedge clk);
    foreach (u_mem.completed[j]) begin
      if (u_mem.completed[j].number == error_burst) error_addr = u_mem.completed[j].addr;
    end
    repeat (100) @(posedge clk);
    check(irq[1] == 1'b1, "ring interrupt line low after an error response");
    rd(RegIntStatus, data);
    check(data[IntRingHalt] == 1'b1 && data[IntRingDrop] == 1'b1, $sformatf(
          "ring interrupts %h after an error response", data[15:4]));
    rd(ring_reg(0, RegRingStatus), data);
    check(data[1:0] == 2'd2 && data[5:4] == 2'(RespSlverr), $sformatf(
          "dump ring status %h after SLVERR", data));
    next_seq = data[31:16];
    rd(ring_reg(0, RegRingWrPtr), wr_ptr);
    check(RingBase[0] + 64'(wr_ptr) == error_addr, $sformatf(
          "write pointer at %h, failing burst at %h", RingBase[0] + 64'(wr_ptr), error_addr));

    // the measurement ring carries on
    repeat (3) begin
      repeat (300) @(posedge clk);
      @(negedge clk);
      event_pins[0] = 1'b1;
      repeat (300) @(posedge clk);
      @(negedge clk);
      event_pins[0] = 1'b0;
    end
    repeat (200) @(posedge clk);
    read_ring(1);
    check(event_records.size() == 3, $sformatf(
          "%0d event records with the dump ring halted", event_records.size()));

    // records before the failing burst are all in host memory and correct
    read_ring(0);
    model_catch_up();
    published_records = records_read[0];
    repeat (20_000) @(posedge clk);
    rd(ring_reg(0, RegRingWrPtr), data);
    check(data == wr_ptr, $sformatf("write pointer moved from %h to %h while halted", wr_ptr, data));
    rd(ring_reg(0, RegRingStatus), data);
    next_seq = data[31:16];
    rd(ring_reg(0, RegRingDropped), data);
    dropped = data;
    check(dropped > 0 && next_seq == published_records + dropped, $sformatf(
          "halted ring: %0d published, %0d dropped, next sequence %0d", published_records, dropped,
          next_seq));

    // recovery: disable, wait for idle, reset the read pointer and enable again
    foreach (chans[j]) chans[j].resync = 1'b1;
    wr(ring_reg(0, RegRingCtrl), 32'h0);
    do rd(ring_reg(0, RegRingStatus), data); while (data[2] || data[1:0] != 2'd0);
    wr(ring_reg(0, RegRingRdPtr), 32'h0);
    ring_rd[0] = 0;
    ring_seq[0] = 0;
    wr(ring_reg(0, RegRingCtrl), 32'h1);
    wr(RegIntStatus, 32'((1 << (IntRingHalt + 0)) | (1 << (IntRingDrop + 0))));
    check(irq[1] == 1'b0, "ring interrupt line high after the clear");
    $display("[cycle %0d] ring 0 halted at %h with %0d records dropped, enabled again", cycle,
             wr_ptr, dropped);

    run_and_compare(u_rf0.index + 40_000);
    u_mem.aw_ready_permille = 1000;
    u_mem.w_ready_permille = 1000;
    u_mem.b_delay_max = 0;
    repeat (10_000) @(posedge clk);
    finish_all();
    skipped = 0;
    foreach (chans[j]) begin
      check(!chans[j].resync, $sformatf("channel %0d: no dump after the ring was enabled again",
                                       chans[j].channel));
      skipped += chans[j].skipped;
      $display("channel %0d (%s): %0d dumps bit-exact, %0d lost while the ring was halted",
               chans[j].channel, chans[j].cfg.mode.name(), chans[j].matched, chans[j].skipped);
    end
    check(skipped >= dropped, $sformatf("%0d dumps missing, %0d counted as dropped", skipped,
                                        dropped));
    rd(ring_reg(0, RegRingDropped), data);
    check(data == 0, $sformatf("%0d records dropped after recovery", data));
    for (int b = 0; b < Bands; b++) check_band_clean(b);
    $display("%0d dump records, %0d bursts", records_read[0], u_mem.bursts_done);
  endtask
