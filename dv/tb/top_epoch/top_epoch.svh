  // EPOCH RECORD SETS OF EVERY CHANNEL
  if (1) begin : g_epoch
    import nen_model_epoch_dpi::*;

    localparam longint WatchdogCycles = 3_000_000;
    localparam longint StartBlock = 4;
    localparam longint NoEnd = 64'h7fff_ffff_ffff_ffff;

    // Epoch schedule of the first group, 16 blocks apart. The band-1 sample lies 1,000 samples after
    // the band-0 one. Epoch k sits at block 24 + 16 k of band 0.
    localparam longint EpochFirst = 24 * 512;
    localparam longint EpochPeriod = 16 * 512;
    localparam longint Band1Offset = 1000;
    localparam int unsigned GroupEpochs = 8;  // epochs 0 to 7 of the first group, the last one cut
    localparam int unsigned WrapEpoch = 1;  // code wrap, dump and epoch on one sample
    localparam int unsigned StopAfter = 1;  // channels stopped between epochs 1 and 2
    localparam int unsigned OverflowEpoch = 3;  // band-1 overflow in the integrations of epoch 3
    localparam int unsigned ResetAfter = 3;  // band-1 reset between the samples of epochs 3 and 4
    localparam int unsigned DisableAfter = 6;  // schedule disabled between the samples of epochs 6 and 7
    localparam longint SwitchIndex = EpochFirst + 2 * EpochPeriod + 3000;  // scalar to vector
    localparam longint OverflowIndex = EpochFirst + OverflowEpoch * EpochPeriod - 800;  // band 1
    localparam int unsigned OverflowEdges = 80;
    localparam longint ModelSkip = OverflowIndex + 40;  // the overflow fill the model is given
    localparam longint FillSlack = 16;  // samples after the burst that may still find the FIFO full
    localparam longint Margin = 3;  // blocks between a host action and an epoch sample
    localparam int unsigned SetRecords = 1 + Channels;
    localparam int unsigned StopFrom = BandChannels * 20 / 36;  // first context of a band stopped
    // The second group starts four band-1 channels again, so that channels stopped by the band
    // reset stay absent. A band with too few channels left running takes the ones the stops left.
    localparam int unsigned RestartFirst = (StopFrom > 4) ? 0 : StopFrom;  // context of band 1
    localparam int unsigned Restarted = (BandChannels - RestartFirst < 4) ? BandChannels - RestartFirst : 4;

    localparam string Band0Args = {
      "--seed 41 --ppm 100 --ca prn=5,cn0=50,dopp=1500,code=966.3 ",
      "--ca prn=12,cn0=47,dopp=-2200,code=600.6"
    };
    localparam string Band1Args = "--seed 42 --ppm -100 --mem cn0=52,dopp=-900,code=40.4,carrier=1176.45e6,ppb=1,chips=";

    // record rings in host memory
    localparam logic [63:0] DumpRingBase = 64'h0000_0040_0010_0000;
    localparam int unsigned DumpRingLog2 = 17;
    localparam logic [63:0] EpochRingBase = 64'h0000_0040_0080_0000;
    localparam int unsigned EpochRingLog2 = 18;

    `include "top_host.svh"

    // ==========================================================================
    // ARRIVAL OF EPOCH SAMPLES
    // ==========================================================================
    // Core cycle of the sample clock edge that captured each watched index, per band and band era.
    int     era    [Bands];
    longint arrival[longint];

    function automatic longint arrival_key(int b, int e, longint index);
      return (longint'(b) << 62) | (longint'(e) << 56) | index;
    endfunction

    for (genvar b = 0; b < Bands; b++) begin : g_arrival
      initial begin
        wait (scenario == ScenarioEpoch);
        forever begin
          longint index;
          @(posedge sample_clk[b]);
          // the driver advances its index at this edge, so the sample captured here is one behind
          #1ps;
          index = ((b == 0) ? u_rf0.index : u_rf1.index) - 1;
          if (index >= 0 && !arrival.exists(arrival_key(b, era[b], index))) begin
            arrival[arrival_key(b, era[b], index)] = cycle;
          end
        end
      end
    end

    // Overflow fills and gaps that each band's front end hands to its ring, by band era. Time is never
    // shifted, so fills may lie only where the test dropped samples.
    longint fills[Bands][2][$];

    for (genvar b = 0; b < Bands; b++) begin : g_fills
      initial begin
        wait (scenario == ScenarioEpoch);
        forever begin
          @(posedge clk);
          if (rst_n && u_dut.fe_valid[b] && (u_dut.fe_sample[b].overflow || u_dut.fe_sample[b].gap)) begin
            fills[b][era[b]].push_back(longint'(u_dut.fe_sample[b].index));
          end
        end
      end
    end

    // time base value in 2^-32 sample at core cycle m, nominal rate and no steering
    function automatic logic [95:0] time_base(longint m);
      longint ticks = m - time_zero - 4;
      if (ticks < 0) ticks = 0;
      return 96'(ticks) << 29;
    endfunction

    // ==========================================================================
    // TRACKS
    // ==========================================================================
    typedef struct {
      int           channel;
      int           band;
      int           era;
      chan_cfg_t    cfg;
      loop_coef_t   coef;
      int           generation;
      longint       end_index;      // band index from which the track no longer latches
      int           end_kind;       // entry once it has ended
      longint       model_end;      // the model runs to here
      longint       complete;       // dumps closing before here must be in host memory
      bit           compare;        // dumps compared bit-exact
      bit           has_command;
      chandle       model;
      dump_t        hw[$];
      dump_t        want[$];
      epoch_latch_t latch[$];
      int           latch_mode[$];
      int           latch_gen[$];
    } track_t;

    // The front-end and loop models and the fed index are the shared bench's.
    track_t tracks[$];
    int generation[Channels];
    chandle era_ring[Bands][2];
    longint era_first[Bands][2];  // first index of each band era
    longint reset_index;  // band-1 index when its reset came
    int switch_channel;  // scalar, switched to vector through the command queue
    int wrap_channels[$];  // code wrap, dump and epoch on one sample
    longint time_zero;  // first cycle with rst_n high, cycle 0 of the time base

    typedef struct {
      int     group;
      int     number;
      longint index[Bands];
      int     state[Bands];     // 0 normal, 1 band lost, 2 cut
      bit     cut;
      int     present;          // channels with a latch
      int     band_era[Bands];
    } set_t;

    set_t sets[$];
    longint group_first[2];
    longint group_offset[2];
    longint disable_cycle;

    // The front-end model takes the entries the hardware popped, from the first one. The model is
    // not given one entry inside the band-1 burst, so it makes an overflow fill there and the block
    // carries the flag.
    function automatic void feed_band(int b, longint upto);
      if (b == 1 && era[1] == 0 && fed[1] <= ModelSkip && upto > ModelSkip) begin
        feed(1, ModelSkip);
        fed[1]++;
      end
      feed(b, upto);
    endfunction

    function automatic longint epoch_index(int group, int number, int b);
      return group_first[group] + longint'(number) * EpochPeriod + ((b == 1) ? group_offset[group] : 0);
    endfunction

    // Runs a model track to sample t, closing the scalar loop at every dump.
    function automatic void run_to(int k, longint t);
      dump_t d;
      loop_update_t u;
      int r;
      epoch_latch_t l;
      forever begin
        r = nen_model_chan_run(tracks[k].model, era_ring[tracks[k].band][tracks[k].era], t);
        check(r >= 0, $sformatf("channel %0d: model run failed", tracks[k].channel));
        while (model_dump_pop(
            tracks[k].model, d
        )) begin
          tracks[k].want.push_back(d);
          if (d.mode != ModeVector) begin
            check(model_loop_dump(loop_model, d, u) == 1, $sformatf(
                  "channel %0d: no model update", d.channel));
            void'(nen_model_chan_update(
                tracks[k].model,
                int'(u.generation),
                int'(u.carr_correction),
                longint'(signed'(u.code_correction))
            ));
          end
        end
        while (model_latch_pop(tracks[k].model, l)) tracks[k].latch.push_back(l);
        if (r != RunWait) break;
      end
    endfunction

    // The model follows each epoch sample to the sample after it, where the mode and generation in
    // force at the epoch sample are read.
    function automatic void run_model(int k);
      longint targets[$];
      chandle h = nen_model_chan_new(tracks[k].channel);
      tracks[k].model = h;
      check(model_chan_start(h, tracks[k].cfg) == 0, "model start");
      nen_model_chan_set_generation(h, tracks[k].generation);
      if (tracks[k].cfg.mode != ModeVector) begin
        model_loop_coef(loop_model, tracks[k].channel, tracks[k].coef);
        nen_model_loop_commit(loop_model, tracks[k].channel, tracks[k].generation);
      end
      if (tracks[k].has_command) begin
        check(nen_model_chan_command(h, SwitchIndex, 0, 0, 0, 0, 0, 0, 1, int'(ModeVector), 13) == 0,
              "model command");
      end
      foreach (sets[s]) begin
        longint index = sets[s].index[tracks[k].band];
        if (sets[s].band_era[tracks[k].band] != tracks[k].era) continue;
        if (index < longint'(tracks[k].cfg.start_block) * 512 || index >= tracks[k].model_end)
          continue;
        check(nen_model_chan_epoch(h, index, sets[s].number) == 0, "model epoch");
        targets.push_back(index);
      end
      targets.sort();
      foreach (targets[j]) begin
        run_to(k, targets[j] + 1);
        tracks[k].latch_mode.push_back(int'(nen_model_state_field(h, StateMode)));
        tracks[k].latch_gen.push_back(int'(nen_model_state_field(h, StateGeneration)));
        check(tracks[k].latch.size() == j + 1, $sformatf(
              "channel %0d: model gave %0d latches by epoch sample %0d",
              tracks[k].channel,
              tracks[k].latch.size(),
              targets[j]
              ));
      end
      run_to(k, tracks[k].model_end);
    endfunction

    // ==========================================================================
    // EXPECTED ENTRIES
    // ==========================================================================
    // The track that decides a channel's entry at band index I of band era e: the last one started
    // at or before it.
    function automatic int track_at(int channel, int e, longint index);
      int found = -1;
      foreach (tracks[k]) begin
        if (tracks[k].channel != channel) continue;
        if (tracks[k].era < e || (tracks[k].era == e && longint'(tracks[k].cfg.start_block) * 512 <= index))
          found = k;
      end
      return found;
    endfunction

    function automatic int entry_kind(int channel, int e, longint index);
      int k = track_at(channel, e, index);
      if (k < 0) return EntryDisabled;
      if (tracks[k].era == e && index < tracks[k].end_index) return EntryPresent;
      return tracks[k].end_kind;
    endfunction

    function automatic void add_entry(chandle h, int channel, int e, longint index);
      int kind = entry_kind(channel, e, index);
      int k;
      int flags;
      epoch_latch_t l;
      bit found = 1'b0;
      if (kind != EntryPresent) begin
        nen_model_epoch_entry(h, channel, kind, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        return;
      end
      k = track_at(channel, e, index);
      foreach (tracks[k].latch[j]) begin
        if (longint'(tracks[k].latch[j].index) == index) begin
          l = tracks[k].latch[j];
          flags = {
            l.flags.band_gen,
            3'b0,
            l.flags.blanked,
            l.flags.overrun,
            l.flags.overflow,
            l.flags.gap,
            l.flags.valid
          };
          nen_model_epoch_entry(h, channel, EntryPresent, 0, tracks[k].latch_gen[j],
                                tracks[k].latch_mode[j], flags, longint'(l.code_frac),
                                int'(l.code_chip), int'(l.code_epoch), int'(l.carr_phase),
                                int'(l.carr_whole), int'(l.dump_count));
          found = 1'b1;
        end
      end
      check(found, $sformatf("channel %0d: no model latch at %0d", channel, index));
    endfunction

    // ==========================================================================
    // EPOCH RECORDS
    // ==========================================================================
    int unsigned epoch_records;
    int unsigned present_latches;
    int unsigned invalid_latches;
    int unsigned absent_count[6];
    int unsigned record_errors;
    int unsigned stray_fills;
    int unsigned burst_fills;
    longint first_stray;
    longint last_stray;

    // An entry time must lie between the capture edge of its sample and a bound on the crossing and
    // front-end latency, since the exact cycle is internal to the block.
    localparam longint EntryLatencyMax = 400;

    task automatic check_sets(longint wr_ptr);
      longint offset = 0;
      foreach (sets[s]) begin
        chandle h = nen_model_epoch_new(sets[s].number, sets[s].index[0], sets[s].index[1]);
        int present = 0;
        int unsigned errors_before = record_errors;
        bit measured[Bands];
        logic [95:0] at[Bands];
        record_t r;
        nen_model_epoch_channels(h, Channels);
        nen_model_epoch_absence(h, int'(sets[s].state[0] == 1), int'(sets[s].state[1] == 1),
                                int'(sets[s].cut));
        for (int c = 0; c < Channels; c++) begin
          int b = (c >= BandChannels) ? 1 : 0;
          int e = sets[s].band_era[b];
          longint index = sets[s].index[b];
          if (sets[s].state[b] == 0) add_entry(h, c, e, index);
        end

        // the band's sample reached the core after the epoch opened and before a later commit
        for (int b = 0; b < Bands; b++) begin
          longint key = arrival_key(b, sets[s].band_era[b], sets[s].index[b]);
          measured[b] = sets[s].state[b] == 0 && arrival.exists(key) &&
              (sets[s].group == 1 || arrival[key] + EntryLatencyMax < disable_cycle);
          nen_model_epoch_time(h, b, int'(measured[b]), 0, 0, 0);
        end
        nen_model_epoch_skew(h, int'(measured[0] && measured[1]), 0);

        check(offset + 64 * SetRecords <= wr_ptr, $sformatf(
              "epoch ring holds %0d bytes, set %0d missing", wr_ptr, s));
        for (int k = 0; k < SetRecords; k++) begin
          for (int beat = 0; beat < RecordBeats; beat++) begin
            r[beat] = u_mem.read_beat(EpochRingBase + offset + 16 * beat);
          end
          check(r[0][31:16] == 16'(epoch_records), $sformatf(
                "epoch ring record %0d has sequence %0d", epoch_records, r[0][31:16]));
          for (int beat = 0; beat < RecordBeats; beat++) begin
            logic [127:0] want = model_beat(h, k, beat);
            logic [127:0] mask = '1;
            if (beat == 0) mask[31:16] = '0;
            if (k == 0 && beat == 1) mask[127:64] = '0;
            if (k == 0 && beat >= 2) mask[95:0] = '0;
            // every record is compared before the test stops, so one run shows all differences
            if ((r[beat] & mask) != (want & mask)) begin
              if (record_errors < 40)
                $display(
                    "group %0d epoch %0d record %0d beat %0d: %h, model %h (differs in %h)",
                    sets[s].group,
                    sets[s].number,
                    k,
                    beat,
                    r[beat],
                    want,
                    (r[beat] ^ want) & mask
                );
              record_errors++;
            end
            checks++;
          end
          if (k == 0) begin
            if (sets[s].group == 0 && sets[s].number == OverflowEpoch) begin
              check(r[0][34] && !r[0][32], $sformatf(
                    "epoch %0d record %h: no overflow from the band-1 burst", OverflowEpoch, r[0]));
            end
            at[0] = r[2][95:0];
            at[1] = r[3][95:0];
            for (int b = 0; b < Bands; b++) begin
              if (measured[b]) begin
                longint m = arrival[arrival_key(b, sets[s].band_era[b], sets[s].index[b])];
                check(at[b] >= time_base(m - 2) && at[b] <= time_base(m + EntryLatencyMax), $sformatf(
                      "group %0d epoch %0d band %0d: entry time %h, sample captured at time %h",
                      sets[s].group,
                      sets[s].number,
                      b,
                      at[b],
                      time_base(
                          m
                      )
                      ));
              end
            end
            if (measured[0] && measured[1]) begin
              check(r[1][127:64] == 64'(at[1] - at[0]), $sformatf(
                    "group %0d epoch %0d: skew %h, entry times differ by %h",
                    sets[s].group,
                    sets[s].number,
                    r[1][127:64],
                    64'(at[1] - at[0])
                    ));
            end
          end else begin
            int kind = nen_model_epoch_final_kind(h, k - 1);
            absent_count[kind]++;
            if (kind == EntryPresent) begin
              present++;
              present_latches++;
              if (!r[0][32]) invalid_latches++;
            end
          end
          epoch_records++;
          offset += 64;
        end
        check(present == sets[s].present, $sformatf(
              "group %0d epoch %0d: %0d channels latched, the case needs %0d",
              sets[s].group,
              sets[s].number,
              present,
              sets[s].present
              ));
        $display(
            "group %0d epoch %0d at %0d / %0d: %s", sets[s].group, sets[s].number, sets[s].index[0],
            sets[s].index[1],
            (record_errors == errors_before) ? $sformatf("%0d records bit-exact", SetRecords) :
            string'("differs from the model"));
        nen_model_epoch_free(h);
      end
      check(offset == wr_ptr, $sformatf("epoch ring holds %0d bytes, expected %0d", wr_ptr, offset));
    endtask

    // Epoch records so far, one line each with the kinds of the latch records that follow, and the
    // gatherer's counters.
    task automatic show_epoch_ring(string when);
      logic [31:0] wr_ptr;
      logic [31:0] data;
      int kinds[8];
      rd(ring_reg(1, RegRingWrPtr), wr_ptr);
      $display("%s: epoch ring holds %0d records", when, wr_ptr / 64);
      for (longint offset = 0; offset < longint'(wr_ptr); offset += 64) begin
        logic [127:0] beat0 = u_mem.read_beat(EpochRingBase + offset);
        logic [127:0] beat2 = u_mem.read_beat(EpochRingBase + offset + 32);
        logic [127:0] beat3 = u_mem.read_beat(EpochRingBase + offset + 48);
        if (beat0[7:0] == 8'h02) begin
          if (offset > 0) $display("    latch kinds %p", kinds);
          kinds = '{default: 0};
          $display("  seq %0d epoch %0d at %0d: flags %b, present %0d, invalid %0d", beat0[31:16],
                   beat2[127:96], beat0[127:64], beat0[55:48], beat3[103:96], beat3[111:104]);
        end else if (beat0[7:0] == 8'h03) begin
          kinds[beat0[50:48]]++;
        end else begin
          $display("  seq %0d type %h", beat0[31:16], beat0[7:0]);
        end
      end
      if (wr_ptr != 0) $display("    latch kinds %p", kinds);
      rd(TrackBlock + RegTrackEpochCompleted, data);
      $display("  completed %0d", data);
      rd(TrackBlock + RegTrackEpochDropped, data);
      $display("  dropped %0d", data);
      rd(TrackBlock + RegTrackEpochBands, data);
      $display("  bands absent %b", data[1:0]);
    endtask

    // ==========================================================================
    // DUMP RECORDS
    // ==========================================================================
    int unsigned dump_records;

    task automatic read_dump_ring();
      logic [31:0] wr_ptr;
      logic [31:0] data;
      rd(ring_reg(0, RegRingWrPtr), wr_ptr);
      rd(ring_reg(0, RegRingDropped), data);
      check(data == 0, $sformatf("dump ring dropped %0d records", data));
      for (longint offset = 0; offset < longint'(wr_ptr); offset += 64) begin
        record_t r;
        bit [15:0] seq;
        dump_t d;
        int k;
        for (int beat = 0; beat < RecordBeats; beat++)
        r[beat] = u_mem.read_beat(DumpRingBase + offset + 16 * beat);
        check(r[0][7:0] == 8'h01, $sformatf("dump ring record at %0d has type %h", offset, r[0][7:0]
              ));
        d = decode_dump(r);
        seq = r[0][31:16];
        check(seq == 16'(dump_records), $sformatf(
              "dump record %0d has sequence %0d", dump_records, seq));
        k = -1;
        foreach (tracks[j])
        if (tracks[j].channel == int'(d.channel) && tracks[j].generation == int'(d.generation)) k = j;
        check(k >= 0, $sformatf(
              "dump of channel %0d generation %0d, never started", d.channel, d.generation));
        tracks[k].hw.push_back(d);
        dump_records++;
      end
    endtask

    function automatic void compare_dumps(int k);
      check(tracks[k].hw.size() <= tracks[k].want.size(), $sformatf(
            "channel %0d: %0d dumps in host memory, model has %0d",
            tracks[k].channel,
            tracks[k].hw.size(),
            tracks[k].want.size()
            ));
      foreach (tracks[k].hw[j]) begin
        check(same_dump(tracks[k].hw[j], tracks[k].want[j]), $sformatf(
              "channel %0d dump %0d:\n  got   %s\n  model %s",
              tracks[k].channel,
              j,
              dump_text(
                  tracks[k].hw[j]
              ),
              dump_text(
                  tracks[k].want[j]
              )
              ));
      end
      foreach (tracks[k].want[j]) begin
        if (longint'(tracks[k].want[j].index) < tracks[k].complete)
          check(j < tracks[k].hw.size(), $sformatf(
                "channel %0d: model dump %0d at %0d missing",
                tracks[k].channel,
                j,
                tracks[k].want[j].index
                ));
      end
    endfunction

    // ==========================================================================
    // STIMULUS HELPERS
    // ==========================================================================
    // Vector track on a code with random NCO settings, not on any signal.
    function automatic chan_cfg_t random_cfg(int b, longint start_block);
      chan_cfg_t cfg = '0;
      int prns[6] = '{1, 2, 3, 5, 12, 7};
      int pick = $urandom_range(0, 5);
      cfg.code = (b == 0 || $urandom_range(0, 1) == 0) ? ca_code(ca_taps(prns[pick])) : short_code();
      default_taps(cfg);
      cfg.mode = ModeVector;
      cfg.int_periods =
          IntPeriodsWidth'((cfg.code.length == 127) ? $urandom_range(1, 4) : $urandom_range(1, 2));
      cfg.first_dump_epoch = 32'($urandom_range(1, 2));
      cfg.carr_step = CarrPhaseWidth'($urandom_range(0, 900_000) - 450_000);
      cfg.carr_phase = $urandom();
      cfg.code_step = CodeFracWidth'(longint'((ChipRate / SampleRate) * 281474976710656.0) + longint'($urandom_range(
          0, 1_000_000_000)) - 500_000_000);
      cfg.code_chip = CodeChipWidth'($urandom_range(0, int'(cfg.code.length) - 1));
      cfg.code_frac = {16'($urandom()), 32'($urandom())};
      cfg.start_block = block_num_t'(start_block);
      cfg.code_state = model_start_state(cfg);
      return cfg;
    endfunction

    // Code phase at the start block chosen so that the code wraps exactly at sample t, and the first
    // dump closes there: the phase advances by the code step every sample until no correction comes.
    function automatic chan_cfg_t wrap_at(chan_cfg_t cfg, longint t);
      longint span = t - longint'(cfg.start_block) * 512;
      longint period = longint'(cfg.code.length) << 48;
      longint advance = span * longint'(cfg.code_step);
      longint start = (period - advance % period) % period;
      chandle probe = nen_model_chan_new(99);
      cfg.code_chip = CodeChipWidth'(start >>> 48);
      cfg.code_frac = CodeFracWidth'(start);
      cfg.first_dump_epoch = 32'((start + advance) / period);
      cfg.int_periods = 1;
      cfg.code_state = model_start_state(cfg);
      check(model_chan_start(probe, cfg) == 0, "probe start");
      check(nen_model_chan_epoch_sample(probe, int'(cfg.first_dump_epoch), 200_000) == t, $sformatf(
            "code wrap of the probe at %0d, wanted %0d",
            nen_model_chan_epoch_sample(
                probe, int'(cfg.first_dump_epoch), 200_000
            ),
            t
            ));
      return cfg;
    endfunction

    function automatic void add_track(int channel, chan_cfg_t cfg, bit compare, int band_era);
      track_t t;
      t.channel = channel;
      t.band = (channel >= BandChannels) ? 1 : 0;
      t.era = band_era;
      t.cfg = cfg;
      t.coef = make_coef((t.band == 0) ? 1575.42e6 : 1176.45e6, 1.0e-3);
      t.generation = ++generation[channel];
      t.end_index = NoEnd;
      t.end_kind = EntryDisabled;
      t.model_end = NoEnd;
      t.complete = NoEnd;
      t.compare = compare;
      t.has_command = 1'b0;
      tracks.push_back(t);
    endfunction

    function automatic bit is_wrap_channel(int channel);
      int found[$] = wrap_channels.find_first_index(x) with (x == channel);
      return found.size() > 0;
    endfunction

    function automatic int last_track(int channel);
      int found = -1;
      foreach (tracks[k]) if (tracks[k].channel == channel) found = k;
      return found;
    endfunction

    task automatic start_track(int k);
      if (tracks[k].cfg.mode != ModeVector) write_coef(tracks[k].channel, tracks[k].coef);
      stage_channel(tracks[k].cfg);
      commit_generation(tracks[k].channel, CommitStart, tracks[k].generation);
    endtask

    // The host action must fall between the samples of two epochs of the band, with a margin.
    task automatic check_window(int b, longint after_index, longint before_index, string what);
      longint block;
      published(b, block);
      check(block * 512 >= after_index + Margin * 512 && (block + Margin + 1) * 512 <= before_index,
            $sformatf(
            "%s: band %0d published block %0d, outside the window from %0d to %0d",
            what,
            b,
            block,
            after_index,
            before_index
            ));
    endtask

    task automatic epoch_commit(bit enable, longint first, longint offset);
      wr(RegEpochFirstLo, first[31:0]);
      wr(RegEpochFirstHi, first[63:32]);
      wr(RegEpochPeriod, 32'(EpochPeriod));
      wr(RegEpochBand1Offset, offset[31:0]);
      wr(RegTimeCtrl, {30'b0, enable, 1'b0});
      wr(RegTimeCommit, 32'h8);
    endtask

    // ==========================================================================
    // SEQUENCE
    // ==========================================================================
    task automatic run_epoch();
      logic [31:0] data;
      longint block;
      longint block0;
      longint block1;
      fe_cfg_t settings;
      chan_cfg_t cfg;
      int k;
      int unsigned dropped_before;
      int unsigned overflows_before;
      logic [31:0] drops;

      #1ps rst_n = 1'b0;
      watchdog_cycles = WatchdogCycles;
      u_rf0.set_ppm(100.0);
      u_rf1.set_ppm(-100.0);
      check(u_rf0.use_generator(Band0Args) == 0, "band 0 generator");
      check(u_rf1.use_generator({Band1Args, short_chips()}) == 0, "band 1 generator");

      settings = '0;
      settings.gain = 8'd32;
      for (int b = 0; b < Bands; b++) begin
        fe_model[b] = nen_model_fe_new();
        era_ring[b][0] = nen_model_ring_new();
        ring_model[b] = era_ring[b][0];
        model_fe_commit(fe_model[b], settings);
      end
      loop_model = nen_model_loop_new();
      group_first[0] = EpochFirst;
      group_offset[0] = Band1Offset;

      // Tracks of every channel. Channels 0 and 13 follow PRN 5 on band 0 (13 scalar with the loop
      // closed in hardware), channel 36 the short code on band 1. Channels 1 (vector) and 14 (scalar)
      // on band 0 and 37 on band 1 have their code wrap and first dump on the sample of epoch 1.
      // With fewer channels the same roles fall on the first channels of each band, and the scalar
      // wrap channel takes the mode switch where channel 13 would meet a wrap channel.
      wrap_channels = '{1, fold_channel(14), int'(BandChannels) + 1};
      switch_channel = fold_channel(13);
      if (is_wrap_channel(switch_channel)) switch_channel = wrap_channels[1];
      for (int c = 0; c < Channels; c++) begin
        automatic int b = (c >= BandChannels) ? 1 : 0;
        automatic longint wrap = EpochFirst + WrapEpoch * EpochPeriod + ((b == 1) ? Band1Offset : 0);
        if (c == wrap_channels[0] || c == wrap_channels[1])
          cfg = wrap_at(truth_cfg(u_rf0.generator, 1, 100.0, 1575.42e6, -2200.0, ca_code(ca_taps(12)),
                                  (c == wrap_channels[0]) ? ModeVector : ModeScalar, 1, StartBlock), wrap);
        else if (c == wrap_channels[2]) cfg = wrap_at(random_cfg(1, StartBlock), wrap);
        else if (c == 0 || c == switch_channel)
          cfg = truth_cfg(u_rf0.generator, 0, 100.0, 1575.42e6, 1500.0, ca_code(ca_taps(5)),
                          (c == 0) ? ModeVector : ModeScalar, 1, StartBlock);
        else if (c == BandChannels)
          cfg = truth_cfg(u_rf1.generator, 0, -100.0, 1176.45e6, -900.0, short_code(), ModeVector, 2,
                          StartBlock);
        else cfg = random_cfg(b, StartBlock);
        add_track(c, cfg, b == 0, 0);
      end
      tracks[switch_channel].has_command = 1'b1;

      repeat (20) @(posedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      time_zero = cycle;
      repeat (200) @(posedge clk);

      for (int b = 0; b < Bands; b++) fe_setup(b, settings);
      ring_place(0, DumpRingBase, DumpRingLog2);
      ring_place(1, EpochRingBase, EpochRingLog2);
      foreach (tracks[j]) start_track(j);

      // scalar to vector in mid-integration, through the command queue
      wr(RegCmdCtrl, {16'd13, 2'b0, 2'(ModeVector), 1'b0, 1'b1, 2'b0, 1'b0, 7'(switch_channel)});
      wr(RegCmdIndexLo, SwitchIndex[31:0]);
      wr(RegCmdIndexHi, SwitchIndex[63:32]);
      wr(RegCmdPush, 32'h0);

      epoch_commit(1'b1, EpochFirst, Band1Offset);
      for (int n = 0; n < GroupEpochs; n++) begin
        set_t s;
        s.group = 0;
        s.number = n;
        s.cut = n == GroupEpochs - 1;
        for (int b = 0; b < Bands; b++) begin
          s.index[b] = epoch_index(0, n, b);
          s.band_era[b] = 0;
        end
        s.state[0] = s.cut ? 2 : 0;
        s.state[1] = (n <= ResetAfter) ? 0 : 1;
        s.present  = s.cut ? 0 : (n <= StopAfter) ? Channels : (n <= ResetAfter) ? 2 * StopFrom : StopFrom;
        sets.push_back(s);
      end

      fork
        u_rf0.release_reset();
        u_rf1.release_reset();
      join
      $display("[cycle %0d] bands running", cycle);
      repeat (2000) @(posedge clk);
      for (int b = 0; b < Bands; b++) begin
        rd(band_reg(b, RegFeDropped), data);
        era_first[b][0] = longint'(data);
        fed[b] = era_first[b][0];
      end

      // PARTIAL CHANNEL SET
      // Channels 20 to 35 and 56 to 71 stop between epochs 1 and 2, leaving 40 of 72, and the same
      // share of each band with fewer channels.
      wait_band_index(1, epoch_index(0, StopAfter, 1) + (Margin + 2) * 512);
      wait_band_index(0, epoch_index(0, StopAfter, 0) + (Margin + 2) * 512);
      for (int b = 0; b < Bands; b++)
      check_window(b, epoch_index(0, StopAfter, b), epoch_index(0, StopAfter + 1, b), "stops");
      published(0, block0);
      for (int c = StopFrom; c < Channels; c++) begin
        if (c >= BandChannels && c < BandChannels + StopFrom) continue;
        k = last_track(c);
        commit_generation(c, CommitStop, ++generation[c]);
        tracks[k].end_index = epoch_index(0, StopAfter, tracks[k].band) + 1;
      end
      for (int b = 0; b < Bands; b++) begin
        check_window(b, epoch_index(0, StopAfter, b), epoch_index(0, StopAfter + 1, b), "stops");
      end
      published(0, block);
      for (int c = StopFrom; c < Channels; c++) begin
        if (c >= BandChannels && c < BandChannels + StopFrom) continue;
        k = last_track(c);
        tracks[k].model_end = (block + 4) * 512;
        tracks[k].complete = (block0 - 4) * 512;
      end
      $display("[cycle %0d] %0d channels stopped", cycle, Channels - 2 * StopFrom);

      // OVERFLOW
      // Band 1 runs at four times its rate for a few edges, more than the front end takes, so its
      // FIFO drops samples in the integrations that epoch 3 latches.
      rd(band_reg(1, RegFeDropped), data);
      dropped_before = data;
      rd(band_reg(1, RegFeOverflows), data);
      overflows_before = data;
      wait_band_index(1, OverflowIndex);
      u_rf1.set_ppm(3.0e6);
      wait_band_index(1, OverflowIndex + OverflowEdges);
      u_rf1.set_ppm(-100.0);
      repeat (200) @(posedge clk);
      rd(band_reg(1, RegFeDropped), data);
      check(data > dropped_before, "no sample dropped in the band-1 burst");
      rd(band_reg(1, RegFeOverflows), data);
      check(data > overflows_before, "no overflow fill on band 1");
      $display("[cycle %0d] band 1 overflow, %0d overflow fills", cycle, data - overflows_before);

      // Every set so far is whole: no epoch dropped and no record of a set lost at the ring.
      rd(ring_reg(1, RegRingDropped), data);
      rd(TrackBlock + RegTrackEpochDropped, drops);
      if (data != 0 || drops != 0) show_epoch_ring("before the band reset");
      check(data == 0, $sformatf(
            "epoch ring dropped %0d records by band-1 index %0d", data, u_rf1.index));
      check(drops == 0, $sformatf("%0d epochs dropped by band-1 index %0d", drops, u_rf1.index));

      // BAND RESET
      // Band 1 resets while epoch 4 is open in the gatherer and not yet offered to the band's lanes,
      // so every band-1 entry of epoch 4 is band lost, and band 1 stays absent from then on.
      wait_band_index(1, epoch_index(0, ResetAfter, 1) + (Margin + 2) * 512);
      check_window(1, epoch_index(0, ResetAfter, 1), epoch_index(0, ResetAfter + 1, 1), "band reset");
      reset_index = u_rf1.index;
      feed_band(1, reset_index);
      for (int c = BandChannels; c < Channels; c++) begin
        k = last_track(c);
        if (tracks[k].end_index == NoEnd) begin
          tracks[k].end_index = reset_index;
          tracks[k].end_kind  = EntryStopped;
        end
        if (tracks[k].model_end > reset_index) tracks[k].model_end = reset_index;
      end
      era[1] = 1;
      u_rf1.band_reset(20);
      repeat (2000) @(posedge clk);
      check(irq[3] == 1'b0, "channel interrupt line with nothing enabled");
      rd(ChanBlock + RegChanIntStatus, data);
      check(data[1] == 1'b1, $sformatf("band 1 time loss not flagged, channel interrupts %h", data));
      rd(band_reg(1, RegBandStatus), data);
      check(data[15:8] == 8'd1 && data[1], $sformatf("band 1 status %h after its reset", data));
      rd(band_reg(1, RegFeDropped), data);
      era_first[1][1] = longint'(data);
      nen_model_fe_reset(fe_model[1], 1);
      era_ring[1][1] = nen_model_ring_new();
      ring_model[1] = era_ring[1][1];
      fed[1] = era_first[1][1];
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data == 32'h2, $sformatf("epoch bands %h with band 1 reset, expected band 1 absent", data
            ));
      $display("[cycle %0d] band 1 reset at index %0d, restarted from %0d", cycle, reset_index,
               era_first[1][1]);

      // Band-1 fills before the reset other than the first block's padding must lie in the burst. The
      // FIFO holds eight entries, so none can come later than a FIFO's worth after the burst.
      for (int j = 0; j < fills[1][0].size(); j++) begin
        if (fills[1][0][j] < era_first[1][0] || fills[1][0][j] >= reset_index) continue;
        if (fills[1][0][j] < OverflowIndex || fills[1][0][j] > OverflowIndex + OverflowEdges + FillSlack) begin
          if (stray_fills == 0) first_stray = fills[1][0][j];
          last_stray = fills[1][0][j];
          stray_fills++;
        end else burst_fills++;
      end
      $display("band 1: %0d fills in the burst, %0d outside it (from %0d to %0d)", burst_fills,
               stray_fills, first_stray, last_stray);

      // SCHEDULE DISABLED, THEN A NEW GROUP
      // A commit between the samples of epochs 6 and 7 cuts epoch 7, which nen_time presents then
      // and which no lane has been offered yet.
      wait_band_index(0, epoch_index(0, DisableAfter, 0) + (Margin + 2) * 512);
      check_window(0, epoch_index(0, DisableAfter, 0), epoch_index(0, DisableAfter + 1, 0),
                   "schedule disable");
      epoch_commit(1'b0, EpochFirst, Band1Offset);
      disable_cycle = cycle;
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data == 32'h0, $sformatf("epoch bands %h after the commit, expected none absent", data));
      wait_band_index(0, epoch_index(0, DisableAfter + 1, 0) + (Margin + 2) * 512);
      rd(TrackBlock + RegTrackEpochCompleted, data);
      if (data != GroupEpochs) show_epoch_ring("first group");
      check(data == GroupEpochs, $sformatf("%0d epochs completed, expected %0d", data, GroupEpochs));

      // Band 1 comes back on a new offset, with four of its channels started again.
      published(0, block0);
      published(1, block1);
      group_first[1]  = (block0 + 24) * 512;
      group_offset[1] = (block1 - block0) * 512;
      for (int c = BandChannels + RestartFirst; c < BandChannels + RestartFirst + Restarted; c++) begin
        add_track(c, random_cfg(1, block1 + 8), 1'b0, 1);
        start_track(tracks.size() - 1);
      end
      epoch_commit(1'b1, group_first[1], group_offset[1]);
      for (int n = 0; n < 2; n++) begin
        set_t s;
        s.group = 1;
        s.number = n;
        s.cut = 1'b0;
        for (int b = 0; b < Bands; b++) begin
          s.index[b] = epoch_index(1, n, b);
          s.band_era[b] = b;
          s.state[b] = 0;
        end
        s.present = StopFrom + Restarted;
        sets.push_back(s);
      end
      $display("[cycle %0d] second group from %0d, band-1 offset %0d", cycle, group_first[1],
               group_offset[1]);

      wait_band_index(0, epoch_index(1, 1, 0) + (Margin + 4) * 512);
      wait_band_index(1, epoch_index(1, 1, 1) + (Margin + 4) * 512);

      // RESULTS
      rd(TrackBlock + RegTrackEpochCompleted, data);
      if (data != sets.size()) show_epoch_ring("end");
      check(data == sets.size(), $sformatf("%0d epochs completed, expected %0d", data, sets.size()));
      rd(TrackBlock + RegTrackEpochDropped, data);
      check(data == 0, $sformatf("%0d epochs dropped", data));
      rd(TrackBlock + RegTrackEpochBands, data);
      check(data == 0, $sformatf("epoch bands %h at the end", data));
      rd(ring_reg(1, RegRingDropped), data);
      check(data == 0, $sformatf("epoch ring dropped %0d records", data));
      rd(RegCmdStatus, data);
      check(data[0] && data[6:4] == 3'd0 && data[14:8] == 7'(switch_channel) && data[31:16] == 16'd13,
            $sformatf("mode switch outcome %h, expected applied on channel %0d", data, switch_channel));
      rd(RegCmdStatusIndexLo, data);
      check(longint'(data) == SwitchIndex, $sformatf("mode switch applied at %0d", data));
      wr(RegCmdStatusPop, 32'h0);
      rd(band_reg(0, RegFeGaps), data);
      check(data == 0, $sformatf("band 0: %0d gaps", data));
      rd(band_reg(0, RegFeOverflows), data);
      check(longint'(data) == era_first[0][0] % 512, $sformatf("band 0: %0d overflow fills", data));
      for (int b = 0; b < Bands; b++) begin
        rd(band_reg(b, RegRingOverruns), data);
        check(data == 0, $sformatf("band %0d: %0d ring overruns", b, data));
      end

      // model over every sample the hardware has had
      published(0, block0);
      feed_band(0, (block0 + 1) * 512);
      published(1, block1);
      feed_band(1, (block1 + 1) * 512);
      foreach (tracks[j]) begin
        automatic longint last = ((tracks[j].band == 0) ? block0 : block1) + 1;
        if (tracks[j].era == era[tracks[j].band]) begin
          if (tracks[j].model_end > last * 512) tracks[j].model_end = last * 512;
          if (tracks[j].complete > (last - 5) * 512) tracks[j].complete = (last - 5) * 512;
        end
        run_model(j);
      end

      rd(ring_reg(1, RegRingWrPtr), data);
      check_sets(longint'(data));
      read_dump_ring();
      foreach (tracks[j]) if (tracks[j].compare) compare_dumps(j);

      // the corner cases happened in the model as intended
      foreach (tracks[j]) begin
        if (is_wrap_channel(tracks[j].channel) && tracks[j].era == 0) begin
          check(
              tracks[j].latch.size() > WrapEpoch && tracks[j].latch[WrapEpoch].code_chip == 0 &&
                tracks[j].latch[WrapEpoch].dump_count == 1 &&
                tracks[j].latch[WrapEpoch].code_epoch == tracks[j].cfg.first_dump_epoch,
              $sformatf(
              "channel %0d: no code wrap and dump at epoch %0d", tracks[j].channel, WrapEpoch));
        end
        if (tracks[j].channel == switch_channel) begin
          check(
              tracks[j].latch_mode[2] == int'(ModeScalar) && tracks[j].latch_mode[3] == int'(ModeVector),
              $sformatf("channel %0d: mode switch not between epochs 2 and 3", switch_channel));
        end
      end
      check(invalid_latches > 0, "no latch was marked invalid by the overflow");
      check(burst_fills > 0 && stray_fills == 0, $sformatf(
            "band 1 had %0d overflow fills outside the burst from %0d to %0d, first at %0d, last at %0d",
            stray_fills,
            OverflowIndex,
            OverflowIndex + OverflowEdges + FillSlack,
            first_stray,
            last_stray
            ));
      check(record_errors == 0, $sformatf("%0d record beats differ from the model", record_errors));
      check(
          absent_count[EntryBandLost] > 0 && absent_count[EntryCut] > 0 && absent_count[EntryDisabled] > 0 &&
            absent_count[EntryStopped] > 0,
          $sformatf("absent entries by kind %p", absent_count));

      $display("%0d epoch records (%0d present latches, %0d invalid; absent %p), %0d dump records",
               epoch_records, present_latches, invalid_latches, absent_count, dump_records);
    endtask

    initial begin
      wait (scenario == ScenarioEpoch);
      run_epoch();
      finish_scenario();
    end
  end
