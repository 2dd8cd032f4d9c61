// Testbench of the epoch gatherer with one lane model per lane, a time-base model and a record sink.
module tb_epoch_unit #(
    parameter bit Small = 1'b0  // the unit at NEN_CFG_SMALL
);
  timeunit 1ps; timeprecision 1ps;
  import nen_pkg::*;
  import nen_model_epoch_dpi::*;

  localparam nen_cfg_t CFG = Small ? NEN_CFG_SMALL : NEN_CFG_DEFAULT;
  localparam int Lanes = CFG.bands * CFG.lanes_per_band;
  localparam int Channels = nen_channels(CFG);
  localparam int PerLane = CFG.contexts_per_lane;
  localparam int PerBand = Channels / 2;
  localparam int SetRecords = Channels + 1;
  // free records a set needs to leave, from the interface chapter (Reduced configuration)
  localparam int unsigned RoomRecords = Small ? 53 : 121;
  localparam int unsigned PartialEpochs = Small ? 24 : 6;
  localparam longint TbWatchdogCycles = 3_000_000;
  localparam int unsigned TbRandomSeed = 32'h5eed_e90c;
  localparam longint unsigned FarIndex = 64'd4_800_000_000;  // band-0 index of the first epoch

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1302 clk = ~clk;

  // DEVICE UNDER TEST
  logic          [   Lanes-1:0] latch_valid = '0;
  logic          [   Lanes-1:0] latch_ready;
  epoch_latch_t  [   Lanes-1:0] latch = '0;
  epoch_sched_t                 epoch = '0;
  logic                         offer_hold;
  epoch_entry_t  [         1:0] entry = '0;
  epoch_skew_t                  skew = '0;
  logic                         epoch_commit = 1'b0;
  logic          [         1:0] time_lost = '0;
  logic          [Channels-1:0] locked = '0;
  ring_cfg_t                    ring_cfg = '0;
  ring_status_t                 ring_status = '0;
  logic                         rec_valid;
  logic                         rec_ready = 1'b0;
  record_t                      rec;
  epoch_status_t                status;

  nen_epoch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .latch_valid_i (latch_valid),
      .latch_ready_o (latch_ready),
      .latch_i       (latch),
      .epoch_i       (epoch),
      .offer_hold_o  (offer_hold),
      .entry_i       (entry),
      .skew_i        (skew),
      .epoch_commit_i(epoch_commit),
      .time_lost_i   (time_lost),
      .locked_i      (locked),
      .ring_cfg_i    (ring_cfg),
      .ring_status_i (ring_status),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .status_o      (status)
  );

  `include "nen_tb_checks.svh"

  // EPOCHS KNOWN TO THE TESTBENCH
  class epoch_c;
    int unsigned number;
    int unsigned schedule;  // epoch commits before its opening
    longint opened = -1;  // cycle of the opening
    chandle model;  // C model of its set, from the opening on
    longint unsigned index[2];
    bit allocated;
    bit ring_drop;  // dropped when complete, the ring being full
    longint lost_at[2] = '{-1, -1};  // cycle of the band loss
    longint cut_at = -1;
    bit got[Channels];
    epoch_latch_t entry[Channels];
    bit lock[Channels];
    bit measured[2];
    bit damaged[2];
    logic [95:0] at[2] = '{96'h0, 96'h0};
    bit skew_known;
    logic [63:0] skew = 64'h0;
  endclass

  epoch_c epochs[$];
  epoch_c busy[$];  // holding a buffer, in allocation order
  int unsigned expected_drops = 0;
  int unsigned sets_seen = 0;
  int unsigned drop_strobes = 0;
  bit band_absent[2];
  int unsigned entries_kept = 0;
  int unsigned entries_discarded = 0;
  int unsigned lost_entries = 0;
  int unsigned cut_entries = 0;
  int unsigned invalid_entries = 0;
  int unsigned model_sets = 0;
  int unsigned sets_total = 0;  // not cleared by the reset
  int unsigned hold_checks = 0;
  int unsigned commits = 0;  // epoch commits before this cycle
  int unsigned commits_last = 0;  // and before the previous cycle
  chandle model_clock;

  // LANE MODELS
  typedef struct {
    epoch_c       owner;
    epoch_latch_t latch;
    longint       not_before;
  } pending_t;

  pending_t lane_queue[Lanes] [$];
  bit       offering  [Lanes];

  // TIME-BASE STROBES
  typedef struct {
    longint       at_cycle;
    epoch_entry_t value;
  } entry_strobe_t;

  typedef struct {
    longint      at_cycle;
    epoch_skew_t value;
  } skew_strobe_t;

  entry_strobe_t entry_queue[2][$];
  skew_strobe_t skew_queue[$];

  // SETTINGS
  int unsigned ready_percent = 70;
  int unsigned gap_max = 12;
  bit enabled[Channels];
  int stop_after_sample = -1;  // channel stopped between the epoch sample and its latch
  int unsigned invalid_permille = 0;
  bit strobes_on = 1'b1;

  // PACKING FROM THE SPECIFICATION
  function automatic logic [511:0] pack_epoch(epoch_c e);
    logic [511:0] r = '0;
    int unsigned present = 0;
    int unsigned invalid = 0;
    logic [3:0] damage = '0;
    bit lost0 = e.lost_at[0] >= 0;
    bit lost1 = e.lost_at[1] >= 0;
    for (int c = 0; c < Channels; c++) begin
      if (e.got[c] && e.entry[c].kind == LatchPresent) begin
        present++;
        if (!e.entry[c].flags.valid) invalid++;
        damage |= {
          e.entry[c].flags.blanked,
          e.entry[c].flags.overrun,
          e.entry[c].flags.overflow,
          e.entry[c].flags.gap
        };
      end
    end
    r[7:0] = 8'h02;
    r[32] = (invalid == 0) && !lost0 && !lost1 && (e.cut_at < 0);
    r[36:33] = damage;
    r[48] = lost0;
    r[49] = lost1;
    r[50] = e.measured[0];
    r[51] = e.measured[1];
    r[52] = e.skew_known;
    r[53] = e.damaged[0];
    r[54] = e.damaged[1];
    r[55] = e.cut_at >= 0;
    r[127:64] = e.index[0];
    r[128+63:128] = e.index[1];
    r[128+127:128+64] = e.skew;
    r[256+95:256] = e.at[0];
    r[256+127:256+96] = e.number;
    r[384+95:384] = e.at[1];
    r[384+103:384+96] = 8'(present);
    r[384+111:384+104] = 8'(invalid);
    return r;
  endfunction

  function automatic logic [511:0] pack_latch(epoch_c e, int c);
    logic [511:0] r = '0;
    int band = c / PerBand;
    epoch_latch_t l = e.entry[c];
    r[7:0] = 8'h03;
    r[15:8] = 8'(c);
    r[39] = 1'(band);
    r[127:64] = e.index[band];
    r[128+127:128+96] = e.number;
    if (!e.got[c]) begin
      r[50:48] = (e.lost_at[band] >= 0) ? 3'd4 : 3'd5;
      return r;
    end
    case (l.kind)
      LatchPresent: r[50:48] = 3'd0;
      LatchDisabled: r[50:48] = 3'd1;
      LatchStopped: r[50:48] = 3'd2;
      default: r[50:48] = 3'd3;
    endcase
    r[51] = e.lock[c];
    if (l.kind == LatchPresent) begin
      r[32] = !(l.flags.gap || l.flags.overflow || l.flags.overrun);
      r[33] = l.flags.gap;
      r[34] = l.flags.overflow;
      r[35] = l.flags.overrun;
      r[36] = l.flags.blanked;
      r[38:37] = l.mode;
      r[47:40] = l.flags.band_gen;
      r[63:56] = l.generation;
      r[128+47:128] = l.code_frac;
      r[128+63:128+48] = l.code_chip;
      r[128+95:128+64] = l.code_epoch;
      r[256+31:256] = l.carr_phase;
      r[256+63:256+32] = l.carr_whole;
      r[256+95:256+64] = l.dump_count;
    end
    return r;
  endfunction

  // ENTRIES OF ONE EPOCH
  function automatic epoch_latch_t make_entry(epoch_c e, int c);
    epoch_latch_t l = '0;
    int band = c / PerBand;
    l.channel = channel_t'(c);
    l.epoch   = e.number;
    l.index   = e.index[band];
    if (!enabled[c]) begin
      l.kind = latch_kind_e'(1 + pick(3));
    end else if (c == stop_after_sample) begin
      l.kind = LatchDisabled;
    end else begin
      l.kind = LatchPresent;
      l.generation = channel_gen_t'(next_random());
      l.mode = chan_mode_e'(pick(3));
      l.code_frac = {next_random(), next_random()};
      l.code_chip = CodeChipWidth'(next_random());
      l.code_epoch = next_random();
      l.carr_phase = next_random();
      l.carr_whole = next_random();
      l.dump_count = next_random();
      l.flags.band_gen = band_gen_t'(next_random());
      l.flags.blanked = pick(8) == 0;
      if (pick(1000) < invalid_permille) begin
        l.flags.overflow = pick(2) == 0;
        l.flags.gap = !l.flags.overflow || pick(2) == 0;
      end
      l.flags.overrun = pick(200) == 0;
      l.flags.valid   = !(l.flags.gap || l.flags.overflow || l.flags.overrun);
    end
    return l;
  endfunction

  // The schedule presents the epoch for two cycles, as every lane takes it at once, and each lane queues its
  // entries in random order. Entry times come a little later, and about one in six is never sent. A set of the
  // small configuration would complete before its entry times, so its entries wait for them, as they do in the
  // design, where the epoch sample enters the core before any lane latches it.
  function automatic void show(epoch_c e);
    epoch.valid = 1'b1;
    epoch.number = e.number;
    epoch.band0_index = e.index[0];
    epoch.band1_index = e.index[1];
  endfunction

  function automatic void queue_entries(epoch_c e, int taking, longint start);
    for (int l = 0; l < taking; l++) begin
      int order[PerLane];
      longint at = start + longint'(pick(6));
      foreach (order[k]) order[k] = k;
      for (int k = PerLane - 1; k > 0; k--) begin
        int j = int'(pick(k + 1));
        int t = order[k];
        order[k] = order[j];
        order[j] = t;
      end
      for (int k = 0; k < PerLane; k++) begin
        int c = l * PerLane + order[k];
        lane_queue[l].push_back('{owner: e, latch: make_entry(e, c), not_before: at});
        at += longint'(pick(gap_max));
      end
    end
  endfunction

  task automatic present(epoch_c e, int hold = 2, int taking = Lanes);
    @(negedge clk);
    show(e);
    queue_entries(e, taking, cycle + (Small ? 32 : 3));
    for (int b = 0; b < 2; b++) begin
      if (strobes_on && pick(6) != 0) begin
        epoch_entry_t v = '0;
        v.valid = 1'b1;
        v.number = e.number;
        v.at = {next_random(), next_random(), next_random()};
        v.damaged = pick(5) == 0;
        entry_queue[b].push_back('{at_cycle: cycle + 4 + longint'(pick(20)), value: v});
      end
    end
    if (strobes_on && pick(6) != 0) begin
      epoch_skew_t v = '0;
      v.valid  = 1'b1;
      v.number = e.number;
      v.skew   = {next_random(), next_random()};
      skew_queue.push_back('{at_cycle: cycle + 10 + longint'(pick(10)), value: v});
    end
    repeat (hold) @(negedge clk);
    epoch.valid = 1'b0;
  endtask

  function automatic epoch_c new_epoch(int unsigned number, longint unsigned index0, int offset);
    epoch_c e = new();
    e.number   = number;
    e.index[0] = index0;
    e.index[1] = index0 + longint'(offset);
    epochs.push_back(e);
    return e;
  endfunction

  // DRIVERS
  always @(negedge clk) begin
    rec_ready <= (pick(100) < ready_percent);
    if (pick(16) == 0) locked <= Channels'({next_random(), next_random(), next_random()});
    for (int l = 0; l < Lanes; l++) begin
      if (!offering[l] && lane_queue[l].size() > 0 && lane_queue[l][0].not_before <= cycle) begin
        offering[l] = 1'b1;
        latch_valid[l] <= 1'b1;
        latch[l] <= lane_queue[l][0].latch;
      end
    end
    for (int b = 0; b < 2; b++) begin
      entry[b] <= '0;
      if (entry_queue[b].size() > 0 && entry_queue[b][0].at_cycle <= cycle) begin
        entry[b] <= entry_queue[b][0].value;
        void'(entry_queue[b].pop_front());
      end
    end
    skew <= '0;
    if (skew_queue.size() > 0 && skew_queue[0].at_cycle <= cycle) begin
      skew <= skew_queue[0].value;
      void'(skew_queue.pop_front());
    end
  end

  // MONITOR
  typedef struct {
    epoch_c e;
    int     channel;
  } lock_probe_t;

  lock_probe_t lock_probes[$];
  logic [511:0] set_records[$];
  logic sched_seen = 1'b0;
  epoch_c presented;  // the presented epoch while it holds a buffer

  // An entry goes to the open epoch of its number and band index, a strobe to the epoch of its number and schedule
  // that opened before the strobe's cycle.
  function automatic epoch_c find_open(int unsigned number, int band, longint unsigned index);
    foreach (busy[k])
    if (busy[k].number == number && busy[k].index[band] == index && !busy[k].ring_drop) return busy[k];
    return null;
  endfunction

  function automatic epoch_c find_strobed(int unsigned number, int unsigned schedule);
    foreach (busy[k])
    if (busy[k].number == number && busy[k].schedule == schedule && busy[k].opened < cycle &&
        !busy[k].ring_drop)
      return busy[k];
    return null;
  endfunction

  function automatic void forget(epoch_c e);
    if (e.model != null) nen_model_epoch_free(e.model);
    e.model = null;
  endfunction

  // The same set from the C model of the record formats.
  function automatic void compare_model(epoch_c e);
    chandle h = e.model;
    nen_model_epoch_absence(h, int'(e.lost_at[0] >= 0), int'(e.lost_at[1] >= 0),
                            int'(e.cut_at >= 0));
    for (int c = 0; c < Channels; c++) begin
      epoch_latch_t l = e.entry[c];
      if (!e.got[c]) continue;
      nen_model_epoch_entry(h, c, int'(l.kind), int'(e.lock[c]), int'(l.generation), int'(l.mode), {
                            16'(l.flags.band_gen),
                            3'b0,
                            l.flags.blanked,
                            l.flags.overrun,
                            l.flags.overflow,
                            l.flags.gap,
                            l.flags.valid
                            }, longint'(l.code_frac), int'(l.code_chip), int'(l.code_epoch),
                            int'(l.carr_phase), int'(l.carr_whole), int'(l.dump_count));
    end
    for (int k = 0; k < SetRecords; k++) begin
      logic [511:0] want;
      for (int w = 0; w < 8; w++) want[64*w+:64] = 64'(nen_model_epoch_word(h, k, w));
      check(set_records[k] == want, $sformatf(
            "epoch %0d record %0d against the C model:\n  got  %h\n  want %h",
            e.number,
            k,
            set_records[k],
            want
            ));
    end
    forget(e);
    model_sets++;
  endfunction

  function automatic void compare_set();
    epoch_c e;
    int head = -1;
    foreach (busy[k]) begin
      if (!busy[k].ring_drop) begin
        head = k;
        break;
      end
    end
    check(head >= 0, "record set with no epoch expected");
    e = busy[head];
    compare_model(e);
    check(set_records[0] == pack_epoch(e), $sformatf(
          "epoch %0d record:\n  got  %h\n  want %h", e.number, set_records[0], pack_epoch(e)));
    for (int c = 0; c < Channels; c++) begin
      check(set_records[c+1] == pack_latch(e, c), $sformatf(
            "epoch %0d channel %0d record:\n  got  %h\n  want %h",
            e.number,
            c,
            set_records[c+1],
            pack_latch(
                e, c
            )
            ));
      if (!e.got[c]) begin
        if (e.lost_at[c/PerBand] >= 0) lost_entries++;
        else cut_entries++;
      end else if (e.entry[c].kind == LatchPresent && !e.entry[c].flags.valid) begin
        invalid_entries++;
      end
    end
    busy.delete(head);
    sets_seen++;
    sets_total++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 0) check(latch_ready == '0 && !rec_valid, "port open in reset");
    end else begin
      // locks sampled in the cycle after an entry is taken
      foreach (lock_probes[k])
      lock_probes[k].e.lock[lock_probes[k].channel] = locked[lock_probes[k].channel];
      lock_probes.delete();

      // a new epoch takes a free buffer, or is dropped
      if (!epoch.valid) presented = null;
      if (epoch.valid && !sched_seen) begin
        automatic epoch_c e = null;
        foreach (epochs[k])
        if (epochs[k].number == epoch.number && !epochs[k].allocated &&
                                epochs[k].index[0] == epoch.band0_index)
          e = epochs[k];
        check(e != null, "unknown epoch presented");
        if (busy.size() < 2) begin
          e.allocated = 1'b1;
          e.schedule = commits;
          e.opened = cycle;
          e.model = nen_model_epoch_new(int'(e.number), longint'(e.index[0]), longint'(e.index[1]));
          nen_model_epoch_channels(e.model, Channels);
          nen_model_epoch_open(e.model, model_clock);
          for (int b = 0; b < 2; b++) begin
            if (band_absent[b] || time_lost[b]) e.lost_at[b] = cycle;
          end
          busy.push_back(e);
          presented = e;
        end else begin
          expected_drops++;
          presented = null;
        end
      end
      sched_seen = epoch.valid;

      // no other epoch may hold a buffer while the offer hold is clear
      if (epoch.valid && !offer_hold) begin
        foreach (busy[k]) begin
          if (busy[k].ring_drop || (busy[k].number == epoch.number && busy[k].index[0] == epoch.band0_index))
            continue;
          check(1'b0, $sformatf("offer hold clear while epoch %0d holds a buffer", busy[k].number));
        end
        hold_checks++;
      end

      // band losses and schedule commits; the epoch presented in a commit's cycle is cut short, also when
      // it opened in that cycle, and an open epoch of an earlier schedule with the same number is not
      for (int b = 0; b < 2; b++) begin
        if (time_lost[b]) begin
          foreach (busy[k]) if (busy[k].lost_at[b] < 0) busy[k].lost_at[b] = cycle;
        end
      end
      if (epoch_commit && presented != null && presented.cut_at < 0) begin
        foreach (busy[k]) if (busy[k] == presented) presented.cut_at = cycle;
      end
      for (int b = 0; b < 2; b++) begin
        if (time_lost[b]) band_absent[b] = 1'b1;
        else if (epoch_commit) band_absent[b] = 1'b0;
      end

      // entries
      for (int l = 0; l < Lanes; l++) begin
        if (latch_valid[l] && latch_ready[l]) begin
          automatic pending_t p = lane_queue[l].pop_front();
          automatic epoch_c e = p.owner;
          automatic int c = int'(p.latch.channel);
          automatic int band = c / PerBand;
          automatic
          bit
          keep = e.allocated && !e.got[c] && !(e.lost_at[band] >= 0 && e.lost_at[band] <= cycle) &&
              !(e.cut_at >= 0 && e.cut_at <= cycle);
          check(p.latch == latch[l], "lane model out of step");
          if (keep && find_open(e.number, band, e.index[band]) == e) begin
            e.got[c]   = 1'b1;
            e.entry[c] = p.latch;
            lock_probes.push_back('{e: e, channel: c});
            entries_kept++;
          end else begin
            entries_discarded++;
          end
          offering[l] = 1'b0;
          latch_valid[l] <= 1'b0;
        end
      end

      // entry times and skew, each with the schedule of the cycle its sample was presented in
      for (int b = 0; b < 2; b++) begin
        if (entry[b].valid) begin
          automatic epoch_c e = find_strobed(entry[b].number, commits);
          if (e != null) begin
            e.measured[b] = 1'b1;
            e.damaged[b] = entry[b].damaged;
            e.at[b] = entry[b].at;
          end
          foreach (busy[k]) begin
            if (busy[k].ring_drop) continue;
            void'(nen_model_epoch_entry_strobe(busy[k].model, model_clock, b, int'(entry[b].number),
                                               int'(entry[b].damaged), longint'(entry[b].at[95:32]),
                                               int'(entry[b].at[31:0])));
          end
        end
      end
      if (skew.valid) begin
        automatic epoch_c e = find_strobed(skew.number, commits_last);
        if (e != null) begin
          e.skew_known = 1'b1;
          e.skew = skew.skew;
        end
        foreach (busy[k]) begin
          if (busy[k].ring_drop) continue;
          void'(nen_model_epoch_skew_strobe(busy[k].model, model_clock, int'(skew.number),
                                            longint'(skew.skew)));
        end
      end

      // records
      if (rec_valid && rec_ready) begin
        set_records.push_back(rec);
        if (set_records.size() == SetRecords) begin
          compare_set();
          set_records.delete();
        end
      end
      if (status.drop) drop_strobes++;
    end
    commits_last = commits;
    if (epoch_commit) commits++;
    nen_model_epoch_clock_step(model_clock, int'(epoch_commit));
    cycle <= cycle + 1;
  end

  // SCENARIO HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int waited = 0;
    bit busy_lanes = 1'b1;
    while (busy_lanes || busy.size() > 0) begin
      @(posedge clk);
      busy_lanes = 1'b0;
      for (int l = 0; l < Lanes; l++)
      if (lane_queue[l].size() > 0 || offering[l]) busy_lanes = 1'b1;
      for (int b = 0; b < 2; b++) if (entry_queue[b].size() > 0) busy_lanes = 1'b1;
      if (skew_queue.size() > 0) busy_lanes = 1'b1;
      check(++waited < 200000, $sformatf("gatherer did not drain, %0d epochs held", busy.size()));
    end
    wait_cycles(8);
  endtask

  task automatic check_status(string where);
    wait_cycles(2);
    check(status.completed == sets_seen, $sformatf(
          "%s: %0d sets completed, %0d seen", where, status.completed, sets_seen));
    check(status.dropped == expected_drops, $sformatf(
          "%s: %0d dropped, %0d expected", where, status.dropped, expected_drops));
    check(drop_strobes == expected_drops, $sformatf(
          "%s: %0d drop strobes, %0d drops", where, drop_strobes, expected_drops));
    check(status.band_absent == {band_absent[1], band_absent[0]}, $sformatf(
          "%s: band absent %b", where, status.band_absent));
  endtask

  function automatic void enable_all();
    foreach (enabled[c]) enabled[c] = 1'b1;
  endfunction

  function automatic void set_ring(int unsigned free_records);
    ring_cfg.enable = 1'b1;
    ring_cfg.size_log2 = 5'd16;
    ring_cfg.rd_ptr = 32'h0000_4000;
    ring_status.state = RingRunning;
    ring_status.wr_ptr = ring_cfg.rd_ptr - 32'(64 * (free_records + 1));
  endfunction

  int unsigned number = 0;
  longint unsigned next_index = FarIndex;
  int offset = 12345;

  // The next epoch of the schedule, one period of 48,000 samples on.
  function automatic epoch_c next_epoch();
    epoch_c e = new_epoch(number++, next_index, offset);
    next_index += 48000;
    return e;
  endfunction

  task automatic run_epochs(int n, int unsigned spacing);
    for (int k = 0; k < n; k++) begin
      present(next_epoch());
      wait_cycles(spacing);
    end
  endtask

  // SCENARIOS
  task automatic scenario_full_set();
    enable_all();
    invalid_permille = 0;
    run_epochs(6, 150 + pick(100));
    drain();
    check_status("full set");
  endtask

  // five ninths of the channels enabled, one stopped between its epoch sample and its latch, damaged samples
  task automatic scenario_partial();
    foreach (enabled[c]) enabled[c] = 1'b0;
    for (int k = 0; k < Channels * 5 / 9;) begin
      int c = int'(pick(Channels));
      if (!enabled[c]) begin
        enabled[c] = 1'b1;
        k++;
      end
    end
    invalid_permille = 150;
    for (int k = 0; k < PartialEpochs; k++) begin
      stop_after_sample = (k % 2 == 0) ? int'(pick(Channels)) : -1;
      run_epochs(1, 200);
    end
    stop_after_sample = -1;
    drain();
    check_status("partial");
    enable_all();
  endtask

  // The record port is held, so two epochs fill both buffers and the third is dropped whole.
  task automatic scenario_both_busy();
    int unsigned percent = ready_percent;
    ready_percent = 0;
    run_epochs(3, 400);
    wait_cycles(200);
    check(expected_drops > 0, "no epoch dropped with both buffers busy");
    ready_percent = percent;
    drain();
    check_status("both buffers busy");
  endtask

  function automatic int queued_entries();
    int n = 0;
    for (int l = 0; l < Lanes; l++) n += lane_queue[l].size();
    return n;
  endfunction

  // A measurement ring one record short of the room drops a complete epoch.
  task automatic scenario_ring_full();
    epoch_c e;
    set_ring(RoomRecords - 1);
    wait_cycles(8);
    e = next_epoch();
    present(e);
    e.ring_drop = 1'b1;
    expected_drops++;
    while (queued_entries() > 0) @(posedge clk);
    wait_cycles(40);
    foreach (busy[k]) if (busy[k] == e) busy.delete(k);
    forget(e);
    check_status("ring full");
    set_ring(RoomRecords);
    wait_cycles(8);
    run_epochs(2, 300);
    drain();
    check_status("ring with exactly one epoch of room");
    set_ring(1000);
    wait_cycles(8);
  endtask

  // Band 1 resets with an epoch open. The open epoch completes with the band's missing entries absent, later epochs
  // report band 1 absent, and an epoch commit brings it back. Then band 0 resets the same way.
  task automatic scenario_band_reset();
    for (int b = 1; b >= 0; b--) begin
      present(next_epoch());
      // before the entries of the small configuration, whose set would otherwise have left
      wait_cycles(Small ? 10 + int'(pick(15)) : 20 + int'(pick(40)));
      @(negedge clk);
      time_lost[b] = 1'b1;
      @(negedge clk);
      time_lost[b] = 1'b0;
      wait_cycles(300);
      run_epochs(2, 300);
      drain();
      check_status("band reset");
      check(band_absent[b], "band not absent after its reset");
      @(negedge clk);
      epoch_commit = 1'b1;
      @(negedge clk);
      epoch_commit = 1'b0;
      number = 0;
      next_index = FarIndex + 64'd96_000_000 * (2 - b);
      run_epochs(2, 300);
      drain();
      check_status("band back after the commit");
    end
  endtask

  // An epoch commit while an epoch is still presented cuts it short.
  task automatic scenario_cut();
    epoch_c e = next_epoch();
    strobes_on = 1'b0;
    fork
      present(e, 60);
      begin
        repeat (40) @(negedge clk);
        epoch_commit = 1'b1;
        @(negedge clk);
        epoch_commit = 1'b0;
      end
    join
    drain();
    check(e.cut_at >= 0, "epoch not cut");
    strobes_on = 1'b1;
    check_status("cut");
    number = 0;
  endtask

  // An epoch commit in the first cycle in which an epoch is presented, which the time base presents for that cycle
  // only. The epoch is cut short at its opening and its set is written at once, with a band reported absent
  // before the commit kept absent in it. The commit falls 0, 1 or 2 cycles after the opening, with and without
  // band 1 absent and with the other buffer still writing a set or free. Every later epoch completes.
  localparam longint CutOpenWithinCycles = 600;  // two sets of 73 records at a ready rate of 70%, with margin

  task automatic scenario_cut_at_open();
    int unsigned percent = ready_percent;
    strobes_on = 1'b0;
    for (int round = 0; round < 12; round++) begin
      epoch_c e;
      int unsigned delay = round % 3;
      bit absent = (round / 3) % 2 == 1;
      bit other_busy = round >= 6;
      int unsigned sets_before;
      longint commit_cycle;
      if (absent) begin
        @(negedge clk);
        time_lost[1] = 1'b1;
        @(negedge clk);
        time_lost[1] = 1'b0;
      end
      if (other_busy) begin
        // a set of the schedule before is still leaving when the epoch is presented
        ready_percent = 5;
        present(next_epoch(), 2);
        while (queued_entries() > 0) @(posedge clk);
        wait_cycles(Small ? 40 : 20);
      end
      e = next_epoch();
      sets_before = sets_seen + busy.size();
      // Presented for one cycle, an epoch reaches half of the lanes; presented longer, every lane.
      fork
        present(e, 1 + int'(delay), (delay == 0) ? Lanes / 2 : Lanes);
        begin
          repeat (1 + delay) @(negedge clk);
          epoch_commit = 1'b1;
          commit_cycle = cycle;
          @(negedge clk);
          epoch_commit = 1'b0;
        end
      join
      ready_percent = percent;
      while (sets_seen <= sets_before && cycle < commit_cycle + CutOpenWithinCycles) @(posedge clk);
      check(e.cut_at == commit_cycle, $sformatf(
            "round %0d: epoch not cut by the commit %0d cycles after its opening", round, delay));
      check(sets_seen > sets_before, $sformatf(
            "round %0d: no set written within %0d cycles of a commit %0d cycles after the opening", round,
            CutOpenWithinCycles, delay));
      if (absent) check(e.lost_at[1] >= 0, $sformatf("round %0d: band 1 not absent in the cut epoch", round));
      // the next schedule
      number = 0;
      next_index += 64'd96_000_000;
      run_epochs(2, 300);
      drain();
      check_status($sformatf("epochs after a commit %0d cycles after the opening, round %0d", delay, round));
    end
    strobes_on = 1'b1;
  endtask

  // An epoch of one schedule still takes entries after it was handed to every lane, while the next schedule
  // presents an epoch with the same number. That epoch finds both buffers busy and is dropped, and a commit
  // while it is presented must leave the older epoch whole.
  task automatic scenario_cut_spares_older();
    epoch_c older;
    epoch_c second;
    epoch_c newer;
    strobes_on = 1'b0;
    number = 0;
    next_index += 64'd96_000_000;
    older = next_epoch();
    second = next_epoch();
    gap_max = 40;
    present(older, 2);
    present(second, 2);
    gap_max = 12;
    wait_cycles(2);
    @(negedge clk);
    epoch_commit = 1'b1;
    @(negedge clk);
    epoch_commit = 1'b0;
    number = 0;
    next_index += 64'd96_000_000;
    newer = next_epoch();
    fork
      present(newer, 4, 0);
      begin
        repeat (3) @(negedge clk);
        check(queued_entries() > 0, "older epoch complete before the commit");
        epoch_commit = 1'b1;
        @(negedge clk);
        epoch_commit = 1'b0;
      end
    join
    drain();
    check(!newer.allocated, "epoch of the same number found a free buffer");
    check(older.cut_at < 0 && second.cut_at < 0, "an epoch handed to every lane was cut");
    check_status("older epoch of the same number kept");
    number = 0;
    next_index += 64'd96_000_000;
    strobes_on = 1'b1;
  endtask

  // Every lane has taken epoch 0 of a schedule, and the schedule is committed again with the same first index and
  // band-1 offset in the cycle after, while the time base has not yet presented epoch 1. Both buffers then hold an
  // epoch 0 with the same indices. The older one takes the entries the lanes send for it, and the new one is held
  // back from the lanes until the older set has left. The lanes then take it and send entries of their own.
  task automatic scenario_same_first_twice();
    epoch_c older;
    epoch_c newer;
    longint unsigned first;
    strobes_on = 1'b0;
    number = 0;
    next_index += 64'd96_000_000;
    first   = next_index;
    older   = next_epoch();
    gap_max = 40;
    present(older, 2);
    gap_max = 12;
    epoch_commit = 1'b1;
    @(negedge clk);
    epoch_commit = 1'b0;
    number = 0;
    next_index = first;
    newer = next_epoch();
    @(negedge clk);
    show(newer);
    @(posedge clk);
    while (offer_hold) @(posedge clk);
    check(older.got.and() == 1'b1, "new epoch offered before the older one had its entries");
    present(newer, 1);
    drain();
    check(newer.allocated && newer.got.and() == 1'b1, "new epoch 0 without its own entries");
    check(older.cut_at < 0 && newer.cut_at < 0, "an epoch cut without a commit in its presentation");
    check_status("same first index committed twice");
    number = 0;
    next_index += 64'd96_000_000;
    strobes_on = 1'b1;
  endtask

  // The schedule runs ahead of the samples, as it does before a band has started. It presents the next epoch
  // two cycles after every lane model has taken the current one, and each lane model queues up to three epochs,
  // as a lane and its crossing slice do. A lane sends the entries of its oldest epoch once that epoch's samples
  // arrive, the first of them long after the first epochs were presented. Without the offer hold the lanes take
  // three epochs at once and the gatherer drops those that find both buffers busy. With the offer hold the lanes
  // are offered an epoch only while the other buffer is free, and none is dropped.
  localparam int unsigned AheadLanes = 3;
  localparam int unsigned AheadEpochs = 7;

  task automatic scenario_run_ahead(bit hold);
    epoch_c held[Lanes][$];
    longint due[Lanes][$];
    bit taken[Lanes];
    epoch_c e = null;
    int presented = 0;
    int most_held = 0;
    int unsigned drops_before = expected_drops;
    int unsigned sets_before = sets_seen;
    longint first_sample = cycle + 1500;
    bit active = 1'b1;
    strobes_on = 1'b0;
    enable_all();
    while (active) begin
      @(negedge clk);
      // schedule
      if (e == null) begin
        if (presented < AheadEpochs) begin
          e = next_epoch();
          show(e);
          taken = '{default: 1'b0};
        end
      end else if (taken.and() == 1'b1) begin
        epoch.valid = 1'b0;
        presented++;
        e = null;
      end
      if (e != null && epoch.valid && (!hold || !offer_hold)) begin
        for (int l = 0; l < Lanes; l++) begin
          if (!taken[l] && held[l].size() < AheadLanes) begin
            taken[l] = 1'b1;
            held[l].push_back(e);
            due[l].push_back(first_sample + 400 * longint'(presented));
          end
        end
      end
      // lanes: the entries of the oldest epoch once its samples have come, then the next epoch
      active = (presented < AheadEpochs);
      for (int l = 0; l < Lanes; l++) begin
        if (held[l].size() > most_held) most_held = held[l].size();
        if (held[l].size() > 0) active = 1'b1;
        if (held[l].size() > 0 && due[l][0] >= 0 && due[l][0] <= cycle) begin
          longint at = cycle + 1;
          for (int k = 0; k < PerLane; k++) begin
            lane_queue[l].push_back('{owner: held[l][0],
                                    latch: make_entry(held[l][0], l * PerLane + k), not_before: at
                                    });
            at += longint'(pick(gap_max));
          end
          due[l][0] = -1;
        end
        if (held[l].size() > 0 && due[l][0] < 0 && lane_queue[l].size() == 0 && !offering[l]) begin
          void'(held[l].pop_front());
          void'(due[l].pop_front());
        end
      end
    end
    drain();
    $display("schedule ahead, offer hold %0d: lanes queued up to %0d epochs, %0d of %0d dropped",
             hold, most_held, expected_drops - drops_before, AheadEpochs);
    check_status(hold ? "schedule ahead, offers held" : "schedule ahead, no offer hold");
    if (hold) begin
      check(expected_drops == drops_before, "an epoch dropped with the offer hold");
      check(sets_seen == sets_before + AheadEpochs, $sformatf(
            "%0d of %0d epochs written with the offer hold", sets_seen - sets_before, AheadEpochs));
    end else begin
      check(most_held == AheadLanes, $sformatf("lanes queued at most %0d epochs", most_held));
      check(expected_drops >= drops_before + 2, $sformatf(
            "%0d epochs dropped without the offer hold", expected_drops - drops_before));
    end
    strobes_on = 1'b1;
  endtask

  // Reset in mid-traffic, then an entry and a new epoch offered in the first cycle after it.
  task automatic scenario_reset();
    epoch_c e;
    run_epochs(2, 60);
    wait_cycles(30);
    @(negedge clk);
    rst_n = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      lane_queue[l].delete();
      offering[l] = 1'b0;
    end
    latch_valid <= '0;
    entry_queue[0].delete();
    entry_queue[1].delete();
    skew_queue.delete();
    foreach (busy[k]) forget(busy[k]);
    busy.delete();
    set_records.delete();
    lock_probes.delete();
    expected_drops = 0;
    sets_seen = 0;
    drop_strobes = 0;
    band_absent = '{1'b0, 1'b0};
    sched_seen = 1'b0;
    epoch.valid = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    // a stray entry of no epoch waits at lane 0 through the end of the reset
    latch_valid[0] = 1'b1;
    latch[0] = '0;
    offering[0] = 1'b1;
    lane_queue[0].push_back('{owner: new_epoch(32'hffff_ffff, 0, 0), latch: '0, not_before: 0});
    @(negedge clk);
    rst_n = 1'b1;
    number = 0;
    e = next_epoch();
    // presented from the first cycle after the reset
    show(e);
    @(posedge clk);
    check(latch_ready == '0, "entry taken in the first cycle after the reset");
    @(negedge clk);
    epoch.valid = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < PerLane; k++) begin
        lane_queue[l].push_back('{owner: e, latch: make_entry(e, l * PerLane + k),
                                not_before: cycle + 2});
      end
    end
    drain();
    check_status("after reset");
  endtask

  // An epoch of one schedule is handed to every lane and still waits for their entries when the next schedule is
  // committed and presents its epoch 0, whose entry and skew strobes come before those entries. The older epoch
  // keeps its own times, and those that never came stay unmeasured. Its entry strobe in the commit's cycle and its
  // skew strobe in the cycle after still count. Rounds cycle through five cases:
  //   0  band 0 measured before the commit, band 1 in the commit's cycle, the skew in the cycle after
  //   1  band 0 in the commit's cycle, band 1 and the skew never
  //   2  two commits in consecutive cycles, band 0 in the first one's cycle and the skew in the second one's
  //   3  the older schedule's epoch 1 presented and held, cut by the commit, so the new epoch 0 is dropped
  //   4  the older schedule's epoch 1 opens in the commit's cycle, after its band-0 entry and with its band-1
  //      entry in that cycle, so both stay unmeasured, and takes its skew in the next; the new epoch 0 is dropped
  // The time base sends no entry strobe in the cycle after a commit and no skew strobe in the second cycle after.
  localparam int unsigned StrobeRounds = 10;
  localparam longint OlderEntriesAfter = 120;  // cycles from the older epoch's opening to its first entry
  localparam longint HandOverWithin = 2000;  // two sets of 73 records at a ready rate of 70%, with margin

  function automatic epoch_entry_t send_entry(int band, epoch_c e, longint at_cycle);
    epoch_entry_t v = '0;
    v.valid = 1'b1;
    v.number = e.number;
    v.at = {next_random(), next_random(), next_random()};
    v.damaged = pick(5) == 0;
    entry_queue[band].push_back('{at_cycle: at_cycle, value: v});
    return v;
  endfunction

  function automatic epoch_skew_t send_skew(epoch_c e, longint at_cycle);
    epoch_skew_t v = '0;
    v.valid = 1'b1;
    v.number = e.number;
    v.skew = {next_random(), next_random()};
    skew_queue.push_back('{at_cycle: at_cycle, value: v});
    return v;
  endfunction

  function automatic void check_times(epoch_c e, string what, epoch_entry_t sent[2], epoch_skew_t sent_skew);
    for (int b = 0; b < 2; b++) begin
      check(e.measured[b] == sent[b].valid, $sformatf(
            "%s: band-%0d entry time measured %0d, sent %0d", what, b, e.measured[b], sent[b].valid));
      if (sent[b].valid)
        check(e.at[b] == sent[b].at && e.damaged[b] == sent[b].damaged, $sformatf(
              "%s: band-%0d entry time %h, sent %h", what, b, e.at[b], sent[b].at));
    end
    check(e.skew_known == sent_skew.valid && (!sent_skew.valid || e.skew == sent_skew.skew), $sformatf(
          "%s: skew %0d %h, sent %0d %h", what, e.skew_known, e.skew, sent_skew.valid, sent_skew.skew));
  endfunction

  task automatic pulse_commit();
    @(negedge clk);
    epoch_commit = 1'b1;
    @(negedge clk);
    epoch_commit = 1'b0;
  endtask

  task automatic scenario_strobe_after_commit();
    for (int round = 0; round < StrobeRounds; round++) begin
      int unsigned variant = round % 5;
      int unsigned drops_before = expected_drops;
      int unsigned sets_before = sets_seen;
      epoch_c older;
      epoch_c held = null;
      epoch_c newer;
      epoch_c following;
      epoch_entry_t older_sent[2] = '{default: '0};
      epoch_entry_t newer_sent[2] = '{default: '0};
      epoch_skew_t older_skew = '0;
      epoch_skew_t newer_skew = '0;
      epoch_skew_t held_skew = '0;
      longint opened;
      longint commit_at;
      longint last_commit;
      longint newer_open;
      longint newer_band_at[2];
      longint handed;
      string where = $sformatf("strobes across a commit, round %0d", round);

      // the older schedule
      next_index += 64'd96_000_000;
      pulse_commit();
      wait_cycles(1 + int'(pick(3)));
      older = new_epoch(0, next_index, int'(pick(61)) - 30);
      if (variant >= 3) held = new_epoch(1, older.index[0] + 64'd16_777_216, int'(older.index[1] - older.index[0]));
      newer = new_epoch(0, older.index[0] + 60 + longint'(pick(191)), int'(pick(61)) - 30);
      @(negedge clk);
      show(older);
      opened = cycle;
      queue_entries(older, Lanes, opened + OlderEntriesAfter);
      commit_at = opened + 24 + longint'(pick(8));
      last_commit = commit_at + ((variant == 2) ? 1 : 0);
      newer_open = last_commit + 2 + longint'(pick(3));

      // strobes of the older epoch
      case (variant)
        0: begin
          older_sent[0] = send_entry(0, older, opened + 4 + longint'(pick(8)));
          older_sent[1] = send_entry(1, older, commit_at);
          older_skew = send_skew(older, commit_at + 1);
        end
        1: begin
          older_sent[0] = send_entry(0, older, commit_at);
        end
        2: begin
          older_sent[1] = send_entry(1, older, commit_at - 2);
          older_sent[0] = send_entry(0, older, commit_at);
          older_skew = send_skew(older, commit_at + 1);
        end
        default: begin
          longint band0_at = opened + 4 + longint'(pick(8));
          longint band1_at = opened + 4 + longint'(pick(8));
          older_sent[0] = send_entry(0, older, band0_at);
          older_sent[1] = send_entry(1, older, band1_at);
          older_skew = send_skew(older, ((band0_at > band1_at) ? band0_at : band1_at) + 1);
          if (variant == 4) begin
            void'(send_entry(0, held, commit_at - 3));
            void'(send_entry(1, held, commit_at));
            held_skew = send_skew(held, commit_at + 1);
          end
        end
      endcase

      // strobes of the new epoch 0, from samples presented after its opening
      for (int b = 0; b < 2; b++) newer_band_at[b] = newer_open + 2 + longint'(pick(6));
      for (int b = 0; b < 2; b++) newer_sent[b] = send_entry(b, newer, newer_band_at[b]);
      newer_skew = send_skew(newer, ((newer_band_at[0] > newer_band_at[1]) ? newer_band_at[0] :
                                     newer_band_at[1]) + 1);

      // schedule and commits, one cycle per step
      while (cycle < newer_open) begin
        @(negedge clk);
        epoch_commit = (cycle == commit_at) || (cycle == last_commit);
        if (cycle == opened + 2 || cycle == last_commit + 1) epoch.valid = 1'b0;
        if (held != null && cycle == ((variant == 3) ? opened + 3 : commit_at)) show(held);
        if (cycle == newer_open) show(newer);
      end

      // the lanes take the new epoch once the offer hold clears
      while (offer_hold && cycle < newer_open + HandOverWithin) @(negedge clk);
      check(!offer_hold, $sformatf("%s: new epoch held from the lanes for %0d cycles", where,
                                   HandOverWithin));
      handed = cycle;
      queue_entries(newer, Lanes, handed + (Small ? 32 : 3));
      repeat (2) @(negedge clk);
      epoch.valid = 1'b0;

      // the next epoch of the new schedule
      following = new_epoch(1, newer.index[0] + 48000, int'(newer.index[1] - newer.index[0]));
      drain();
      present(following);
      drain();
      check_status(where);

      // cases of the round
      check(older.allocated && older.cut_at < 0, $sformatf("%s: older epoch cut or dropped", where));
      check_times(older, $sformatf("%s, older epoch", where), older_sent, older_skew);
      if (held != null) begin
        check(held.cut_at == commit_at, $sformatf("%s: held epoch not cut by the commit", where));
        check_times(held, $sformatf("%s, held epoch", where), '{default: '0}, held_skew);
        check(!newer.allocated && expected_drops == drops_before + 1, $sformatf(
              "%s: new epoch 0 not dropped at its opening", where));
      end else begin
        check(newer.allocated && newer.cut_at < 0 && expected_drops == drops_before, $sformatf(
              "%s: new epoch 0 cut or dropped", where));
        check_times(newer, $sformatf("%s, new epoch 0", where), newer_sent, newer_skew);
      end
      check(sets_seen == sets_before + 3, $sformatf("%s: %0d sets", where, sets_seen - sets_before));
    end
  endtask

  int unsigned checks_before = 0;

  function automatic void scenario_checks(string name);
    $display("%s: %0d checks", name, checks - checks_before);
    checks_before = checks;
  endfunction

  initial begin
    model_clock = nen_model_epoch_clock_new();
    set_ring(1000);
    enable_all();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    scenario_full_set();
    scenario_checks("full set");
    scenario_partial();
    scenario_checks("partial");
    scenario_both_busy();
    scenario_checks("both busy");
    scenario_ring_full();
    scenario_checks("ring full");
    scenario_band_reset();
    scenario_checks("band reset");
    scenario_cut();
    scenario_checks("cut");
    scenario_cut_at_open();
    scenario_checks("cut at opening");
    scenario_cut_spares_older();
    scenario_checks("cut spares older");
    scenario_same_first_twice();
    scenario_checks("same first index twice");
    scenario_run_ahead(1'b0);
    scenario_checks("run ahead");
    scenario_run_ahead(1'b1);
    scenario_checks("run ahead with hold");
    scenario_reset();
    scenario_checks("reset");
    scenario_full_set();
    scenario_checks("full set after reset");
    scenario_strobe_after_commit();
    scenario_checks("strobes across a commit");
    $display(
        "sets %0d, entries kept %0d, discarded %0d, band-lost %0d, cut %0d, invalid %0d, checks %0d",
        sets_seen, entries_kept, entries_discarded, lost_entries, cut_entries, invalid_entries,
        checks);
    $display("%0d sets checked against the C model, offer hold clear in %0d checked cycles",
             model_sets, hold_checks);
    check(lost_entries > 0 && cut_entries > 0 && invalid_entries > 0, "a case was not reached");
    check(model_sets == sets_total && hold_checks > 0, "a check was not reached");
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
