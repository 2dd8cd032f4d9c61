// Each band reset alone and the core reset alone in mid-traffic, with a register read and an RF
// sample in the first cycle after each reset ends, and the outcomes of the interface chapter. The
// band-1 reset also finds an epoch open and an acquisition capture waiting on the band.

  localparam int ResetChannels[6] = '{0, 13, 26, 36, 49, 62};
  localparam chan_mode_e ResetModes[6] = '{
      ModeVector, ModeScalar, ModeHybrid, ModeVector, ModeScalar, ModeVector
  };
  localparam int ResetPeriods[6] = '{1, 2, 1, 1, 2, 2};
  localparam longint ResetPhase = 20_000;  // band-0 samples of traffic between resets

  int reset_tags_flushed[$];
  int reset_tags_applied[$];
  int unsigned reset_tag = 1000;

  // After a flush BAND_PUBLISHED keeps the block from before it, and only BAND_STATUS bit 0 says
  // that a block has been published since. Wait for the bit before reading the block.
  task automatic wait_published(int b, output longint block);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      rd(band_reg(b, RegBandStatus), status);
      check(++polls < 20_000, $sformatf("band %0d: no block published after its reset", b));
    end while (!status[0]);
    published(b, block);
  endtask

  // generator sample of index 0 since the band's last reset
  function automatic longint generator_base(int b);
    return (b == 0) ? u_rf0.reset_buffer_base : u_rf1.reset_buffer_base;
  endfunction

  task automatic reset_start_band(int b, longint start_block, longint base);
    int k;
    foreach (ResetChannels[i]) begin
      if (ResetChannels[i] / 36 == b)
        start_track(ResetChannels[i], short_cfg(b, ResetModes[i], ResetPeriods[i], start_block,
                                                base), k);
    end
  endtask

  // two far-ahead commands on every running channel of the band
  task automatic reset_queue_commands(int b, bit flushed);
    longint pub;
    published(b, pub);
    foreach (chans[k]) begin
      if (chans[k].band == b && chans[k].stop_index == 64'h7fff_ffff_ffff_ffff) begin
        for (int j = 0; j < 2; j++) begin
          nco_cmd_t c = '0;
          c.channel = channel_t'(chans[k].channel);
          c.tag = 16'(reset_tag++);
          c.index = sample_index_t'((pub + 30 + 5 * j) * 512 + 77 + j);
          c.carr_adjust = 32'h1000_0000;
          push_command(c);
          if (flushed) reset_tags_flushed.push_back(int'(c.tag));
          else begin
            reset_tags_applied.push_back(int'(c.tag));
            check(model_command(chans[k].model, c) == 0, "model command");
          end
        end
      end
    end
  endtask

  // The tracks of band b (or of both bands) stop where the hardware lost them.
  function automatic void reset_stop_tracks(int b, longint pub, longint last_index);
    foreach (chans[k]) begin
      if ((b < 0 || chans[k].band == b) && chans[k].stop_index == 64'h7fff_ffff_ffff_ffff) begin
        chans[k].stop_index = ((pub + 2) * 512 < last_index) ? (pub + 2) * 512 : last_index;
        chans[k].complete = (pub - 2) * 512;
      end
    end
  endfunction

  task automatic band_reset_alone(int b);
    longint pub;
    longint last_index;
    longint first;
    logic [31:0] data;
    logic [31:0] flushes;
    int other = 1 - b;

    reset_queue_commands(b, 1'b1);
    reset_queue_commands(other, 1'b0);
    rd(band_reg(b, RegRingFlushes), flushes);
    published(b, pub);

    // hold the band in reset for 40 sample clocks
    last_index = (b == 0) ? u_rf0.index : u_rf1.index;
    if (b == 0) u_rf0.rst_no = 1'b0;
    else u_rf1.rst_no = 1'b0;
    $display("[cycle %0d] band %0d reset at index %0d, block %0d published", cycle, b, last_index,
             pub);
    feed(b, last_index - 16);
    reset_stop_tracks(b, pub, last_index - 16);
    foreach (chans[k]) if (chans[k].band == b) model_run(k, chans[k].stop_index);
    repeat (320) @(posedge clk);

    // the first sample after the reset ends is presented at the first sample clock edge
    if (b == 0) u_rf0.release_reset();
    else u_rf1.release_reset();
    nen_model_fe_reset(fe_model[b], 1);
    ring_model[b] = nen_model_ring_new();
    band_gen[b] = (band_gen[b] + 1) % 256;
    repeat (3000) @(posedge clk);

    rd(band_reg(b, RegBandStatus), data);
    published(b, pub);
    $display("[cycle %0d] band %0d: BAND_STATUS %h, BAND_PUBLISHED %0d after its reset", cycle, b,
             data, pub);
    rd(band_reg(b, RegFeDropped), data);
    first = longint'(data);
    fed[b] = first;
    rd64(band_reg(b, RegFeCfgIndexLo), first);
    check(first == fed[b], $sformatf("band %0d: settings adopted at %0d, first entry %0d", b,
                                     first, fed[b]));
    rd(band_reg(b, RegBandStatus), data);
    check(data[1] == 1'b1 && data[15:8] == 8'(band_gen[b]), $sformatf(
          "band %0d status %h after its reset: discontinuity and generation %0d expected", b,
          data, band_gen[b]));
    rd(band_reg(other, RegBandStatus), data);
    check(data[1] == 1'b0 && data[15:8] == 8'(band_gen[other]), $sformatf(
          "band %0d status %h after the other band's reset", other, data));
    rd(ChanBlock + RegChanIntStatus, data);
    check(data[IntTimeLost+b] == 1'b1 && data[IntTimeLost+other] == 1'b0, $sformatf(
          "band interrupts %h after the band %0d reset", data[5:0], b));
    check(irq[3] == 1'b1, "band interrupt line low after a band reset");
    rd(band_reg(b, RegRingFlushes), data);
    check(data > flushes, $sformatf("band %0d ring flushes %0d, %0d before its reset", b, data,
                                    flushes));
    $display("[cycle %0d] band %0d: first entry %0d after its reset, %0d ring flushes", cycle, b,
             fed[b], data);

    // queued commands of the band are flushed
    pop_outcomes();
    foreach (reset_tags_flushed[i]) begin
      int tag = reset_tags_flushed[i];
      check(outcome_of.exists(tag) && outcome_of[tag].status == CmdFlushed, $sformatf(
            "tag %0d after the band reset: %s", tag,
            outcome_of.exists(tag) ? outcome_of[tag].status.name() : "no outcome"));
    end
    reset_tags_flushed.delete();

    // the old tracks of the band end bit-exact, then the band restarts
    wait_published(b, pub);
    read_ring(0);
    model_catch_up();
    foreach (chans[k]) if (chans[k].band == b) finish_track(k);
    wr(band_reg(b, RegFeCommit), 32'h2);
    wr(ChanBlock + RegChanIntStatus, 32'(1 << (IntTimeLost + b)));
    rd(band_reg(b, RegBandStatus), data);
    check(data[1] == 1'b0, $sformatf("band %0d discontinuity not cleared (%h)", b, data));
    wait_published(b, pub);
    $display("[cycle %0d] band %0d: block %0d published, tracks start at %0d", cycle, b, pub,
             pub + 3);
    reset_start_band(b, pub + 3, generator_base(b));
  endtask

  // Band b reset alone while an epoch is open and an acquisition capture waits on the band. The
  // epoch schedule starts far beyond the run, so its epoch stays open and is never offered to a
  // lane, and the job names a block far ahead. The job must end with status BandReset.
  task automatic band_reset_epoch_capture(int b);
    localparam logic [31:0] RegEpochFirstLo = 32'h210;
    localparam logic [31:0] RegEpochFirstHi = 32'h214;
    localparam logic [31:0] RegEpochPeriod = 32'h218;
    localparam logic [31:0] AcqBlock = 32'h0002_0000;
    localparam logic [31:0] RegAcqJobCtrl = 32'h000;
    localparam logic [31:0] RegAcqJobBlockLo = 32'h004;
    localparam logic [31:0] RegAcqJobBlockHi = 32'h008;
    localparam logic [31:0] RegAcqResampleStep = 32'h010;
    localparam logic [31:0] RegAcqCodeStep = 32'h014;
    localparam logic [31:0] RegAcqSearch = 32'h020;
    localparam logic [31:0] RegAcqCodeLength = 32'h038;
    localparam logic [31:0] RegAcqPush = 32'h040;
    localparam logic [31:0] RegAcqStatus = 32'h044;
    localparam logic [31:0] RegAcqJobsDone = 32'h048;
    localparam logic [31:0] RegAcqLastResult = 32'h054;
    localparam logic [7:0] Tag = 8'h3C;
    localparam logic [2:0] AcqBandReset = 3'd2;
    longint first;
    longint pub;
    longint block;
    logic [31:0] data;
    logic [31:0] jobs_done;
    int unsigned polls = 0;

    // epoch schedule
    first = u_rf0.index + 64'd100_000_000;
    wr(RegEpochFirstLo, first[31:0]);
    wr(RegEpochFirstHi, first[63:32]);
    wr(RegEpochPeriod, 32'd48_000);
    wr(RegTimeCtrl, 32'h2);
    wr(RegTimeCommit, 32'h8);

    // one coherent and one non-coherent sum of 1,024 points, one bin
    published(b, pub);
    block = pub + 100_000;
    rd(AcqBlock + RegAcqJobsDone, jobs_done);
    wr(AcqBlock + RegAcqJobCtrl, {4'd0, 6'd1, 6'd1, 4'd10, 1'b0, 2'd0, 1'(b), Tag});
    wr(AcqBlock + RegAcqJobBlockLo, block[31:0]);
    wr(AcqBlock + RegAcqJobBlockHi, block[63:32]);
    wr(AcqBlock + RegAcqResampleStep, 32'h0001_8000);
    wr(AcqBlock + RegAcqCodeStep, 32'h1000_0000);
    wr(AcqBlock + RegAcqSearch, 32'h1);
    wr(AcqBlock + RegAcqCodeLength, 32'd1023);
    wr(AcqBlock + RegAcqPush, 32'h0);
    do begin
      rd(AcqBlock + RegAcqStatus, data);
      check(++polls < 100, $sformatf("acquisition status %h: job %h not waiting for its block", data,
                                     Tag));
    end while (!(data[3] && data[5:4] == 2'd1 && data[15:8] == Tag));

    band_reset_alone(b);

    polls = 0;
    do begin
      rd(AcqBlock + RegAcqJobsDone, data);
      check(++polls < 1000, "the waiting capture did not end after its band reset");
    end while (data == jobs_done);
    check(data == jobs_done + 1, $sformatf("%0d jobs done, %0d before the band reset", data,
                                           jobs_done));
    rd(AcqBlock + RegAcqLastResult, data);
    check(data[11:0] == {1'b0, AcqBandReset, Tag}, $sformatf(
          "last acquisition result %h after the band %0d reset, BandReset of job %h expected", data,
          b, Tag));
    $display("[cycle %0d] band %0d reset with an epoch open: job %h ended with BandReset", cycle, b,
             Tag);
  endtask

  task automatic core_reset_alone();
    longint pub[Bands];
    longint last_index[Bands];
    logic [31:0] dropped[Bands];
    logic [31:0] data;
    longint first;

    pop_outcomes();
    for (int b = 0; b < Bands; b++) begin
      rd(band_reg(b, RegFeDropped), dropped[b]);
      published(b, pub[b]);
    end
    read_ring(0);
    model_catch_up();

    // Asserted clear of the falling edge, where the bench checks that no port is active in reset.
    @(negedge clk);
    #100ps rst_n = 1'b0;
    last_index[0] = u_rf0.index;
    last_index[1] = u_rf1.index;
    $display("[cycle %0d] core reset at band indices %0d and %0d", cycle, last_index[0],
             last_index[1]);
    for (int b = 0; b < Bands; b++) begin
      feed(b, last_index[b] - 16);
      foreach (chans[k]) begin
        if (chans[k].band == b && chans[k].stop_index == 64'h7fff_ffff_ffff_ffff) begin
          chans[k].stop_index = last_index[b] - 16;
          chans[k].complete = (pub[b] - 3) * 512;
        end
      end
    end
    foreach (chans[k]) begin
      model_run(k, chans[k].stop_index);
      finish_track(k);
    end
    repeat (30) @(posedge clk);

    // a register read raised in the first cycle after the reset ends
    @(posedge clk);
    #100ps rst_n = 1'b1;
    u_host.delay_max = 0;
    rd(RegId, data);
    check(data == 32'h4E454E41, $sformatf("ID reads %h in the first cycle after reset", data));
    u_host.delay_max = 3;

    for (int b = 0; b < Bands; b++) begin
      nen_model_fe_reset(fe_model[b], 0);
      ring_model[b] = nen_model_ring_new();
      band_gen[b] = 0;
    end
    loop_model = nen_model_loop_new();
    track_of.delete();
    repeat (3000) @(posedge clk);

    for (int b = 0; b < Bands; b++) begin
      rd64(band_reg(b, RegFeCfgIndexLo), first);
      fed[b] = first;
      check(first >= last_index[b], $sformatf(
            "band %0d: first entry %0d after the core reset, %0d reached before it", b, first,
            last_index[b]));
      rd(band_reg(b, RegFeDropped), data);
      check(data > dropped[b], $sformatf(
            "band %0d: %0d entries dropped after the core reset, %0d before", b, data, dropped[b]));
      rd(band_reg(b, RegBandStatus), data);
      check(data[1] == 1'b0 && data[2] == 1'b0, $sformatf(
            "band %0d status %h after the core reset", b, data));
      $display("[cycle %0d] band %0d: first entry %0d after the core reset, %0d dropped in all",
               cycle, b, first, data);
    end
    rd(RegCmdLevel, data);
    check(data == 0, $sformatf("command level %h after the core reset", data));
    rd(ring_reg(0, RegRingStatus), data);
    check(data[2:0] == 3'd0, $sformatf("dump ring status %h after the core reset", data));

    // everything set up again and restarted
    ring_setup(0, 18);
    wr(ChanBlock + RegChanIntEnable, 32'h3);
    for (int b = 0; b < Bands; b++) begin
      wait_published(b, pub[b]);
      $display("[cycle %0d] band %0d: block %0d published, tracks start at %0d", cycle, b, pub[b],
               pub[b] + 3);
      reset_start_band(b, pub[b] + 3, generator_base(b));
    end
  endtask

  task automatic run_reset();
    logic [31:0] data;
    watchdog_cycles = 6_000_000;
    short_code_bands(100.0, -100.0, 51);
    fe_cfg[0].dc_enable = 1'b0;
    fe_cfg[0].dc_shift = 5'd0;
    model_init();
    core_up();
    ring_setup(0, 18);
    wr(ChanBlock + RegChanIntEnable, 32'h3);
    reset_start_band(0, 4, 0);
    reset_start_band(1, 4, 0);
    bands_up();

    run_and_compare(ResetPhase);
    band_reset_alone(0);
    run_and_compare(u_rf0.index + ResetPhase);
    band_reset_epoch_capture(1);
    run_and_compare(u_rf0.index + ResetPhase);
    core_reset_alone();
    run_and_compare(u_rf0.index + ResetPhase);

    finish_all();
    pop_outcomes();
    foreach (reset_tags_applied[i]) begin
      int tag = reset_tags_applied[i];
      check(outcome_of.exists(tag) && outcome_of[tag].status == CmdApplied, $sformatf(
            "tag %0d on the band without a reset: %s", tag,
            outcome_of.exists(tag) ? outcome_of[tag].status.name() : "no outcome"));
    end
    foreach (chans[k]) begin
      $display("channel %0d gen %0d (band %0d, %s): %0d dumps bit-exact", chans[k].channel,
               chans[k].generation, chans[k].band, chans[k].cfg.mode.name(), chans[k].matched);
      check(chans[k].matched >= 2, $sformatf("channel %0d gen %0d: only %0d dumps",
                                            chans[k].channel, chans[k].generation,
                                            chans[k].matched));
    end
  endtask
