// Entry times of the epoch samples of both bands and their skew, with nen_time presenting the schedule.
module tb_time_entry;
  timeunit 1ps; timeprecision 1ps;
  import nen_pkg::*;

  localparam longint TbWatchdogCycles = 400_000;
  localparam int unsigned TbRandomSeed = 32'h7177_e0e1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1302 clk = ~clk;

  // DEVICES
  time_cfg_t                  cfg = '0;
  time_commit_t               commit = '0;
  time_t                      time_base;
  time_status_t               status;
  epoch_sched_t               epoch;
  logic                       epoch_advance = 1'b0;
  logic         [        1:0] sample_valid = '0;
  fe_sample_t   [        1:0] sample = '0;
  epoch_entry_t [        1:0] entry;
  epoch_skew_t                skew;

  /* verilator lint_off PINCONNECTEMPTY */
  nen_time u_time (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .commit_i       (commit),
      .time_o         (time_base),
      .pps_o          (),
      .pps_edge_o     (),
      .pps_error_o    (),
      .status_o       (status),
      .event_i        ('0),
      .rec_valid_o    (),
      .rec_ready_i    (1'b1),
      .rec_o          (),
      .epoch_o        (epoch),
      .epoch_advance_i(epoch_advance)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nen_time_entry u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_i        (time_base),
      .load_i        (commit.epoch),
      .epoch_i       (epoch),
      .period_i      (cfg.epoch_period),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .entry_o       (entry),
      .skew_o        (skew)
  );

  `include "nen_tb_checks.svh"

  // REFERENCE
  // The watch of each band follows the schedule from its first epoch after a commit, one period per epoch.
  bit              armed[2];
  longint unsigned watch[2];
  int unsigned     watch_number[2];
  longint unsigned period;
  bit              load_pending;
  epoch_entry_t    expected_entry[2][$];
  epoch_skew_t     expected_skew[$];
  bit              last_known[2];
  int unsigned     last_number[2];
  time_t           last_at[2];
  int unsigned     entries_seen[2];
  int unsigned     skews_seen;
  int unsigned     damaged_seen;
  longint          skew_due[$];

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit hit[2];
      // outputs due this cycle
      for (int b = 0; b < 2; b++) begin
        if (entry[b].valid) begin
          check(expected_entry[b].size() > 0, $sformatf("band %0d entry strobe not expected", b));
          check(entry[b] == expected_entry[b][0], $sformatf("band %0d entry %0d at %h damaged %0d, expected %0d at %h",
                                                            b, entry[b].number, entry[b].at, entry[b].damaged,
                                                            expected_entry[b][0].number, expected_entry[b][0].at));
          void'(expected_entry[b].pop_front());
          entries_seen[b]++;
        end else begin
          check(expected_entry[b].size() == 0, $sformatf("band %0d entry strobe missing", b));
        end
      end
      if (skew.valid) begin
        check(expected_skew.size() > 0 && skew_due[0] == cycle, "skew strobe not expected now");
        check(skew == expected_skew[0], $sformatf("skew %0d of epoch %0d, expected %0d of %0d", skew.skew,
                                                  skew.number, expected_skew[0].skew, expected_skew[0].number));
        void'(expected_skew.pop_front());
        void'(skew_due.pop_front());
        skews_seen++;
      end else begin
        check(skew_due.size() == 0 || skew_due[0] != cycle, "skew strobe missing");
      end

      // inputs of this cycle, seen by the watches as they stood before it
      for (int b = 0; b < 2; b++) begin
        hit[b] = !commit.epoch && armed[b] && sample_valid[b] && sample[b].index == watch[b];
        if (hit[b]) begin
          automatic epoch_entry_t e = '0;
          e.valid = 1'b1;
          e.number = watch_number[b];
          e.at = time_base;
          e.damaged = sample[b].gap || sample[b].overflow;
          if (e.damaged) damaged_seen++;
          expected_entry[b].push_back(e);
          watch[b] += period;
          watch_number[b]++;
        end
      end
      if (commit.epoch) begin
        load_pending = 1'b1;
        armed = '{1'b0, 1'b0};
        last_known = '{1'b0, 1'b0};
        period = cfg.epoch_period;
      end else if (load_pending && epoch.valid) begin
        load_pending = 1'b0;
        armed = '{1'b1, 1'b1};
        watch[0] = epoch.band0_index;
        watch[1] = epoch.band1_index;
        watch_number = '{epoch.number, epoch.number};
      end
      if (hit[0] || hit[1]) begin
        for (int b = 0; b < 2; b++) begin
          if (hit[b]) begin
            last_known[b] = 1'b1;
            last_number[b] = watch_number[b] - 1;
            last_at[b] = time_base;
          end
        end
        if (last_known[0] && last_known[1] && last_number[0] == last_number[1]) begin
          automatic epoch_skew_t s = '0;
          automatic time_t d = last_at[1] - last_at[0];
          s.valid = 1'b1;
          s.number = last_number[0];
          s.skew = d[63:0];
          expected_skew.push_back(s);
          skew_due.push_back(cycle + 2);
        end
      end
    end
    cycle <= cycle + 1;
  end

  // SAMPLE STREAMS
  // Each band delivers one sample every 7 to 9 cycles, band 1 on its own phase. About one sample in six is a gap or an
  // overflow fill.
  longint unsigned next_index[2];
  int              wait_left[2];
  bit              streams_on;

  always @(negedge clk) begin
    for (int b = 0; b < 2; b++) begin
      sample_valid[b] <= 1'b0;
      if (streams_on) begin
        if (wait_left[b] == 0) begin
          automatic fe_sample_t s = '0;
          s.index = next_index[b];
          s.gap = (next_random() % 12) == 0;
          s.overflow = (next_random() % 12) == 0;
          sample[b] <= s;
          sample_valid[b] <= 1'b1;
          next_index[b]++;
          wait_left[b] = 6 + int'(next_random() % 3);
        end else begin
          wait_left[b]--;
        end
      end
    end
    // lanes take every epoch a few cycles after it is presented
    epoch_advance <= epoch.valid && !epoch_advance && (next_random() % 4 == 0);
  end

  task automatic epoch_commit(longint unsigned first, int unsigned epoch_period, int offset);
    @(negedge clk);
    cfg.epoch_enable = 1'b1;
    cfg.epoch_first = first;
    cfg.epoch_period = epoch_period;
    cfg.epoch_band1_offset = offset;
    commit.epoch = 1'b1;
    @(negedge clk);
    commit = '0;
  endtask

  task automatic run_until(longint unsigned band0_index);
    int unsigned waited = 0;
    while (next_index[0] < band0_index) begin
      @(posedge clk);
      check(++waited < 200000, "streams stalled");
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge clk);

    // indices that cross 2^32, band 1 ahead by a negative offset
    next_index[0] = 64'hffff_f000;
    next_index[1] = 64'hffff_f000 - 64'd37;
    streams_on = 1'b1;
    epoch_commit(64'hffff_f200, 700, -37);
    run_until(64'h1_0000_2000);

    // band 1 jumps back by 100,000 samples and sees nothing of the old schedule
    begin
      automatic int unsigned seen_before = entries_seen[1];
      next_index[1] = next_index[0] - 64'd100000;
      run_until(64'h1_0000_3000);
      check(entries_seen[1] == seen_before, $sformatf("band 1 entry after its jump: %0d entries, watch %h, stream %h", entries_seen[1] - seen_before, watch[1], next_index[1]));
    end

    // a new schedule with an offset that matches the jump picks band 1 up again
    epoch_commit(next_index[0] + 300, 450, -100000 + 5);
    run_until(next_index[0] + 6000);

    // an epoch whose sample has already gone by is never seen, and the commit of a first index behind the stream
    // leaves the watch waiting
    begin
      automatic int unsigned seen_before = entries_seen[0];
      epoch_commit(next_index[0] - 10, 450, 0);
      run_until(next_index[0] + 2000);
      check(entries_seen[0] == seen_before, "entry for an index already passed");
    end
    streams_on = 1'b0;
    repeat (20) @(posedge clk);

    $display("entries %0d and %0d, skews %0d, damaged %0d, checks %0d", entries_seen[0], entries_seen[1],
             skews_seen, damaged_seen, checks);
    check(entries_seen[0] > 10 && entries_seen[1] > 10 && skews_seen > 10 && damaged_seen > 0,
          "too few entries seen");
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
