// Commands through the queue at named samples, with every outcome and dump against the model.

  // ==========================================================================
  // EXPECTED OUTCOMES
  // ==========================================================================
  typedef enum int {
    ExpectApply,    // applied at its sample, or refused there by the chip window rule (model decides)
    ExpectLate,
    ExpectStatus    // a fixed status given in status
  } want_e;

  typedef struct {
    nco_cmd_t    cmd;
    want_e     want;
    cmd_status_e status;
    int          track;
  } sent_t;

  sent_t sent[$];
  int unsigned next_tag = 1;
  int track_of_channel[int];

  function automatic nco_cmd_t new_command(int channel, longint index);
    nco_cmd_t c = '0;
    c.channel = channel_t'(channel);
    c.index = sample_index_t'(index);
    c.tag = 16'(next_tag++);
    return c;
  endfunction

  // A random mix of step changes and phase adjustments that keeps the channel near its signal.
  function automatic nco_cmd_t random_command(int channel, longint index);
    nco_cmd_t c = new_command(channel, index);
    chan_cfg_t cfg = chans[track_of_channel[channel]].cfg;
    int unsigned pick = next_random();
    if (pick[0]) begin
      c.set_carr_step = 1'b1;
      c.carr_step = cfg.carr_step + 32'(int'(next_random() % 4001) - 2000);
    end
    if (pick[1]) begin
      c.set_code_step = 1'b1;
      c.code_step = cfg.code_step + CodeFracWidth'(longint'(next_random() % 2_000_001) - 1_000_000);
    end
    if (pick[2]) c.carr_adjust = 32'(next_random());
    if (pick[3])
      c.code_adjust = CodeAdjWidth'(longint'(signed'(32'(next_random()))) * 64'sd32768);
    if (!pick[0] && !pick[1] && !pick[2] && !pick[3]) c.carr_adjust = 32'h4000_0000;
    return c;
  endfunction

  task automatic send(nco_cmd_t c, want_e want, cmd_status_e status = CmdApplied);
    sent_t s;
    s.cmd = c;
    s.want = want;
    s.status = status;
    s.track = track_of_channel.exists(int'(c.channel)) ? track_of_channel[int'(c.channel)] : -1;
    push_command(c);
    sent.push_back(s);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  localparam longint CmdRunSamples = 136_000;  // band-0 samples before the final check
  localparam longint CmdStartBlock = 4;
  localparam int CmdChSteps = 1;  // lane 0, steps and phases at odd samples mid-block
  localparam int CmdChEpoch = 2;  // lane 0, command on the dump sample, then a switch to hybrid
  localparam int CmdChLate = 5;  // lane 0, late commands only
  localparam int CmdChAdjust = 14;  // lane 1, code adjustments of two chips and beyond
  localparam int CmdChSaturated = 27;  // lane 2, a long queue on one channel
  localparam int CmdChScalar = 41;  // lane 3, scalar, switched to vector mid-integration
  localparam int CmdChShort = 40;  // lane 3, commands on the short code
  localparam int CmdChFlush = 60;  // lane 5, fills the status FIFO, then flushed by a stop

  task automatic run_cmds();
    string band0_args;
    string band1_args;
    int k;
    longint pub;
    longint block;
    logic [31:0] data;
    nco_cmd_t c;
    int unsigned reserved;
    int unsigned flush_tags[$];
    longint dump_sample;
    int epoch;

    watchdog_cycles = 6_000_000;
    band0_args = "--seed 31 --ppm 100 --ca prn=5,cn0=50,dopp=1500,code=966.3 --ca prn=12,cn0=47,dopp=-2200,code=600.6";
    band1_args = {"--seed 32 --ppm -100 --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=",
                  short_chips()};
    check(u_rf0.use_generator(band0_args) == 0, "band 0 generator");
    check(u_rf1.use_generator(band1_args) == 0, "band 1 generator");
    fe_cfg[0] = '0;
    fe_cfg[0].gain = 8'd32;
    fe_cfg[1] = '0;
    fe_cfg[1].gain = 8'd32;
    u_rf0.set_ppm(100.0);
    u_rf1.set_ppm(-100.0);
    model_init();

    core_up();
    for (int b = 0; b < Bands; b++) fe_setup(b, fe_cfg[b]);
    ring_setup(0, 18);
    wr(RegIntEnable, 32'((1 << IntCmdStatus) | (1 << IntCmdReject)));

    begin
      chan_cfg_t ca;
      chan_cfg_t sc;
      int ca_channels[5];
      ca = truth_cfg(u_rf0.generator, 0, 100.0, 1575.42e6, 1500.0, ca_code(ca_taps(5)),
                                ModeVector, 1, CmdStartBlock);
      sc = truth_cfg(u_rf1.generator, 0, -100.0, 1176.45e6, -900.0, short_code(),
                                ModeVector, 2, CmdStartBlock);
      ca_channels = '{CmdChSteps, CmdChEpoch, CmdChLate, CmdChAdjust, CmdChSaturated};
      foreach (ca_channels[i]) begin
        start_track(ca_channels[i], ca, k);
        track_of_channel[ca_channels[i]] = k;
      end
      start_track(CmdChShort, sc, k);
      track_of_channel[CmdChShort] = k;
      sc.mode = ModeScalar;
      start_track(CmdChScalar, sc, k);
      track_of_channel[CmdChScalar] = k;
      sc.mode = ModeVector;
      start_track(CmdChFlush, sc, k);
      track_of_channel[CmdChFlush] = k;
    end

    bands_up();
    $display("[cycle %0d] bands running", cycle);
    wait_band_index(0, 6 * 512);
    published(0, pub);
    $display("[cycle %0d] band 0 published block %0d", cycle, pub);

    // far ahead on several channels: steps, phases and modes at odd and even samples mid-block
    for (int j = 0; j < 12; j++) begin
      block = pub + 20 + 14 * j;
      c = random_command(CmdChSteps, block * 512 + 1 + 2 * (next_random() % 255));
      send(c, ExpectApply);
    end
    for (int j = 0; j < 8; j++) begin
      block = pub + 24 + 20 * j;
      c = random_command(CmdChShort, block * 512 + (next_random() % 512));
      send(c, ExpectApply);
    end
    // scalar to vector in the middle of an integration
    c = new_command(CmdChScalar, (pub + 60) * 512 + 301);
    c.set_mode = 1'b1;
    c.mode = ModeVector;
    send(c, ExpectApply);

    // code adjustments: exactly plus and minus two chips, then beyond, and two backward moves
    // close together, which the chip window refuses at the second sample
    c = new_command(CmdChAdjust, (pub + 20) * 512 + 77);
    c.code_adjust = CodeAdjWidth'(64'sd1 << 49);
    send(c, ExpectApply);
    c = new_command(CmdChAdjust, (pub + 24) * 512 + 300);
    c.code_adjust = CodeAdjWidth'(-(64'sd1 << 49));
    send(c, ExpectApply);
    c = new_command(CmdChAdjust, (pub + 28) * 512 + 3);
    c.code_adjust = CodeAdjWidth'((64'sd1 << 49) + 1);
    send(c, ExpectStatus, CmdAdjustRange);
    c = new_command(CmdChAdjust, (pub + 28) * 512 + 5);
    c.code_adjust = CodeAdjWidth'(-(64'sd1 << 49) - 1);
    send(c, ExpectStatus, CmdAdjustRange);
    c = new_command(CmdChAdjust, (pub + 32) * 512 + 1);
    c.code_adjust = CodeAdjWidth'(-(64'sd1 << 49));
    send(c, ExpectApply);
    c = new_command(CmdChAdjust, (pub + 32) * 512 + 3);
    c.code_adjust = CodeAdjWidth'(-(64'sd1 << 49));
    send(c, ExpectApply);
    c = new_command(CmdChAdjust, (pub + 36) * 512 + 510);
    c.code_adjust = CodeAdjWidth'(64'sd3 << 47);
    c.carr_adjust = 32'h8000_0000;
    send(c, ExpectApply);
    c = new_command(CmdChAdjust, (pub + 36) * 512 + 511);
    c.code_adjust = CodeAdjWidth'(-(64'sd5 << 46));
    send(c, ExpectApply);

    // A command on the sample that closes an integration (a code wrap and a dump), after a step
    // change that moves that sample, and a switch to hybrid mode mid-integration.
    c = new_command(CmdChEpoch, (pub + 22) * 512 + 99);
    c.set_code_step = 1'b1;
    c.code_step = chans[track_of_channel[CmdChEpoch]].cfg.code_step + 48'd40_000_000;
    send(c, ExpectApply);
    check(model_command(chans[track_of_channel[CmdChEpoch]].model, c) == 0, "model look-ahead command");
    // the first code epoch, and so the first dump, after block pub + 30
    epoch = 0;
    do begin
      epoch++;
      dump_sample = nen_model_chan_epoch_sample(chans[track_of_channel[CmdChEpoch]].model, epoch,
                                                400_000);
    end while (dump_sample >= 0 && dump_sample <= (pub + 30) * 512 && epoch < 8);
    check(dump_sample > (pub + 30) * 512, $sformatf("no epoch sample found (%0d)", dump_sample));
    // the look-ahead model is rebuilt below, so the command is not applied twice
    c = new_command(CmdChEpoch, dump_sample);
    c.set_carr_step = 1'b1;
    c.carr_step = chans[track_of_channel[CmdChEpoch]].cfg.carr_step + 32'd5000;
    c.carr_adjust = 32'h2000_0000;
    send(c, ExpectApply);
    c = new_command(CmdChEpoch, dump_sample + 21_001);
    c.set_mode = 1'b1;
    c.mode = ModeHybrid;
    send(c, ExpectApply);
    $display("[cycle %0d] command on the dump sample %0d of channel %0d", cycle, dump_sample, CmdChEpoch);

    // a saturated channel: two commands per block every other block, then three in one block,
    // the third of which is late when it reaches a slot
    published(0, pub);
    for (int j = 0; j < 12; j++) begin
      block = pub + 12 + 2 * j;
      c = random_command(CmdChSaturated, block * 512 + 2 * (next_random() % 128) + 1);
      send(c, ExpectApply);
      c = random_command(CmdChSaturated, block * 512 + 300 + (next_random() % 200));
      send(c, ExpectApply);
    end
    block = pub + 12 + 2 * 12;
    c = random_command(CmdChSaturated, block * 512 + 10);
    send(c, ExpectApply);
    c = random_command(CmdChSaturated, block * 512 + 11);
    send(c, ExpectApply);
    c = random_command(CmdChSaturated, block * 512 + 12);
    send(c, ExpectLate);
    pop_outcomes();

    // rejections at push: not after the previous, bad channel; late commands on two channels
    c = random_command(CmdChSteps, (pub + 20) * 512);
    send(c, ExpectStatus, CmdNotAfterPrevious);
    c = new_command(100, (pub + 50) * 512);
    send(c, ExpectStatus, CmdBadChannel);
    published(0, pub);
    c = new_command(CmdChSaturated + 1, (pub - 1) * 512 + 5);
    send(c, ExpectStatus, CmdStopped);
    c = new_command(CmdChLate, (pub - 1) * 512 + 3);
    c.carr_adjust = 32'h100;
    send(c, ExpectLate);
    published(1, pub);
    c = random_command(CmdChShort, (pub - 1) * 512 + 401);
    send(c, ExpectStatus, CmdNotAfterPrevious);
    published(0, pub);
    c = new_command(CmdChAdjust, (pub - 3) * 512 + 6);
    c.carr_adjust = 32'h1000;
    send(c, ExpectStatus, CmdNotAfterPrevious);
    repeat (50) @(posedge clk);
    rd(RegIntStatus, data);
    check(data[IntCmdReject] && data[IntCmdStatus], $sformatf(
          "command interrupts %h after rejections", data[17:16]));
    check(irq[2] == 1'b1, "command interrupt line low after a rejection");
    wr(RegIntStatus, 32'((1 << IntCmdStatus) | (1 << IntCmdReject)));
    pop_outcomes();

    // A late command needs a channel with no earlier command in the queue.
    published(1, pub);
    c = new_command(CmdChFlush, (pub - 1) * 512 + 3);
    c.carr_adjust = 32'h100;
    send(c, ExpectLate);
    published(0, pub);
    c = new_command(CmdChLate, (pub - 1) * 512 + 400);
    c.set_carr_step = 1'b1;
    send(c, ExpectLate);
    c = new_command(CmdChEpoch + 1, 0);
    send(c, ExpectStatus, CmdStopped);
    repeat (400) @(posedge clk);
    pop_outcomes();

    // Every status entry reserved: the next push answers SLVERR and leaves no trace. The flush
    // channel's stop then returns every one of its commands as flushed.
    rd(RegCmdLevel, data);
    reserved = data[15:8];
    published(1, pub);
    $display("[cycle %0d] %0d status entries reserved, filling the rest", cycle, reserved);
    for (int j = 0; j < 64 - int'(reserved); j++) begin
      c = new_command(CmdChFlush, (pub + 100 + j) * 512 + 17);
      c.carr_adjust = 32'(j);
      send(c, ExpectStatus, CmdFlushed);
    end
    rd(RegCmdLevel, data);
    check(data[15:8] == 8'd64, $sformatf("command level %h with every entry reserved", data));
    c = new_command(CmdChFlush, (pub + 400) * 512);
    next_tag--;
    push_command(c, RespSlverr);
    rd(RegCmdLevel, data);
    check(data[15:8] == 8'd64, $sformatf("command level %h after a refused push", data));
    stop_track(track_of_channel[CmdChFlush]);
    repeat (400) @(posedge clk);
    pop_outcomes();
    c = new_command(CmdChFlush, (pub + 500) * 512);
    send(c, ExpectStatus, CmdStopped);

    // run on, collecting outcomes, and wait for every command to have one
    while (u_rf0.index < CmdRunSamples) begin
      repeat (4000) @(posedge clk);
      pop_outcomes();
    end
    pop_outcomes();
    $display("[cycle %0d] %0d commands sent, %0d outcomes", cycle, sent.size(), outcomes_popped);
    check(outcomes_popped == sent.size(), $sformatf(
          "%0d commands sent, %0d outcomes", sent.size(), outcomes_popped));
    rd(RegCmdLevel, data);
    check(data == 0, $sformatf("command level %h at the end", data));

    // outcomes against the expectation; commands placed in slots go to the model
    foreach (sent[j]) begin
      automatic sent_t s = sent[j];
      cmd_status_t o;
      check(outcome_of.exists(int'(s.cmd.tag)), $sformatf("no outcome for tag %0d", s.cmd.tag));
      o = outcome_of[int'(s.cmd.tag)];
      check(o.channel == s.cmd.channel && o.index == s.cmd.index, $sformatf(
            "tag %0d: outcome names channel %0d index %0d, command channel %0d index %0d",
            s.cmd.tag, o.channel, o.index, s.cmd.channel, s.cmd.index));
      case (s.want)
        ExpectApply:
        check(o.status == CmdApplied || o.status == CmdAdjustRange, $sformatf(
              "tag %0d (channel %0d at %0d): %s, expected it applied", s.cmd.tag, s.cmd.channel,
              s.cmd.index, o.status.name()));
        ExpectLate:
        check(o.status == CmdLate, $sformatf("tag %0d (channel %0d at %0d): %s, expected late",
                                             s.cmd.tag, s.cmd.channel, s.cmd.index,
                                             o.status.name()));
        default:
        check(o.status == s.status, $sformatf("tag %0d (channel %0d at %0d): %s, expected %s",
                                              s.cmd.tag, s.cmd.channel, s.cmd.index,
                                              o.status.name(), s.status.name()));
      endcase
    end

    // models rebuilt from the start with the commands that reached a slot
    model_catch_up_prepare();
    foreach (sent[j]) begin
      if (sent[j].want == ExpectApply) begin
        check(model_command(chans[sent[j].track].model, sent[j].cmd) == 0, $sformatf(
              "model refused tag %0d", sent[j].cmd.tag));
      end
    end
    model_catch_up();
    foreach (sent[j]) begin
      if (sent[j].want == ExpectApply) begin
        int tag, status;
        longint index;
        k = sent[j].track;
        check(nen_model_outcome_pop(chans[k].model, tag, status, index) != 0, $sformatf(
              "model has no outcome for tag %0d", sent[j].cmd.tag));
        check(tag == int'(sent[j].cmd.tag) && status == int'(outcome_of[tag].status) &&
              index == longint'(sent[j].cmd.index), $sformatf(
              "tag %0d: outcome %s, model tag %0d status %0d index %0d", sent[j].cmd.tag,
              outcome_of[int'(sent[j].cmd.tag)].status.name(), tag, status, index));
      end
    end

    for (int b = 0; b < Bands; b++) check_band_clean(b);
    read_ring(0);
    model_catch_up();
    // The flush channel is stopped during its second integration, so one dump is all it has.
    foreach (chans[j]) begin
      int unsigned least = (j == track_of_channel[CmdChFlush]) ? 1 : 2;
      published(chans[j].band, pub);
      if (chans[j].complete > (pub - 4) * 512) chans[j].complete = (pub - 4) * 512;
      finish_track(j);
      $display("channel %0d gen %0d (%s): %0d dumps bit-exact", chans[j].channel,
               chans[j].generation, chans[j].cfg.mode.name(), chans[j].matched);
      check(chans[j].matched >= least, $sformatf("channel %0d: only %0d dumps", chans[j].channel,
                                                chans[j].matched));
    end

    $display("%0d commands, %0d records, %0d checks, %0d cycles", sent.size(), records_read[0],
             checks, cycle);
  endtask

  // Models of every track start over, so commands can be given in index order before any runs.
  function automatic void model_catch_up_prepare();
    foreach (chans[k]) begin
      int g = chans[k].generation;
      chans[k].model = nen_model_chan_new(chans[k].channel);
      check(model_chan_start(chans[k].model, chans[k].cfg) == 0, "model restart");
      nen_model_chan_set_generation(chans[k].model, g);
      nen_model_loop_commit(loop_model, chans[k].channel, g);
      chans[k].model_end = longint'(chans[k].cfg.start_block) * 512;
      chans[k].want.delete();
    end
  endfunction

