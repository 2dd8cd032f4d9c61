// Testbench of the dump merge with six random lane streams and backpressure from loop and lock.
module tb_merge_unit;
  timeunit 1ps; timeprecision 1ps;
  import nen_pkg::*;

  localparam int unsigned Lanes = 6;
  localparam int unsigned HoldBound = 12;  // longest hold by the loop or lock side
  localparam longint unsigned Watchdog = 400_000;
  localparam int unsigned Items = 20_000;  // dumps per lane

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1302 clk = ~clk;
  end

  // DEVICE UNDER TEST
  dump_t [Lanes-1:0] lane_dump = '0;
  logic [Lanes-1:0] lane_valid = '0;
  logic [Lanes-1:0] lane_ready;
  dump_t loop_dump;
  logic loop_valid;
  logic loop_ready = 1'b0;
  dump_t lock_dump;
  logic lock_valid;
  logic lock_ready = 1'b0;
  dump_t dma_dump;
  logic dma_valid;

  nen_dump_merge u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lane_dump_i (lane_dump),
      .lane_valid_i(lane_valid),
      .lane_ready_o(lane_ready),
      .loop_dump_o (loop_dump),
      .loop_valid_o(loop_valid),
      .loop_ready_i(loop_ready),
      .lock_dump_o (lock_dump),
      .lock_valid_o(lock_valid),
      .lock_ready_i(lock_ready),
      .dma_dump_o  (dma_dump),
      .dma_valid_o (dma_valid)
  );

  // SETTINGS
  int unsigned offer_percent = 50;  // chance a lane offers a new dump
  int unsigned loop_percent = 50;  // chance the loop side takes
  int unsigned lock_percent = 50;

  // SCOREBOARD
  // Every dump a lane hands over is queued per lane for each of the three outputs.
  dump_t expected_loop[Lanes][$];
  dump_t expected_lock[Lanes][$];
  dump_t expected_dma[Lanes][$];
  int unsigned sent[Lanes];
  int unsigned passed_over[Lanes];
  int unsigned loop_held = 0;
  int unsigned lock_held = 0;
  int unsigned worst_passed_over = 0;
  int unsigned worst_hold;
  int unsigned lost = 0;
  longint unsigned cycle = 0;
  longint unsigned checks = 0;
  dump_t previous_out;
  bit previous_valid = 1'b0;

  function automatic dump_t random_dump(int unsigned lane, int unsigned count);
    dump_t dump;
    dump = '0;
    dump.channel = channel_t'(lane * 12 + $urandom_range(11));
    dump.generation = channel_gen_t'($urandom);
    dump.mode = chan_mode_e'($urandom_range(2));
    dump.index = {$urandom, $urandom};
    dump.code_epoch = $urandom;
    dump.dump_count = count;
    dump.flags = dump_flags_t'($urandom);
    for (int tap = 0; tap < Taps; tap++) begin
      dump.acc[tap].i = $urandom;
      dump.acc[tap].q = $urandom;
    end
    return dump;
  endfunction

  function automatic int unsigned lane_of(channel_t channel);
    return int'(channel) / 12;
  endfunction

  task automatic receive(string side, dump_t dump, ref dump_t expected[Lanes][$]);
    int unsigned lane;
    lane = lane_of(dump.channel);
    if (lane >= Lanes || expected[lane].size() == 0) begin
      $fatal(1, "cycle %0d: %s received an unexpected dump of channel %0d", cycle, side,
             dump.channel);
    end
    if (dump != expected[lane][0]) begin
      $fatal(1, "cycle %0d: %s received dump %0d of lane %0d, expected %0d", cycle, side,
             dump.dump_count, lane, expected[lane][0].dump_count);
    end
    void'(expected[lane].pop_front());
    checks++;
  endtask

  // CYCLE
  // Inputs change after the falling edge, and the transfers of the coming rising edge are read
  // once the inputs have settled.
  bit [Lanes-1:0] handed = '0;

  initial
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", cycle);

      // sources keep a refused dump and its contents
      for (int lane = 0; lane < Lanes; lane++) begin
        if (handed[lane]) lane_valid[lane] = 1'b0;
        if (!lane_valid[lane] && sent[lane] < Items && $urandom_range(99) < offer_percent) begin
          lane_dump[lane]  = random_dump(lane, sent[lane]);
          lane_valid[lane] = 1'b1;
        end
      end

      // loop and lock sides with bounded holds
      loop_ready = $urandom_range(99) < loop_percent || loop_held >= HoldBound;
      lock_ready = $urandom_range(99) < lock_percent || lock_held >= HoldBound;
      #100;
      handed = lane_valid & lane_ready;

      if (!rst_n) begin
        if (lane_ready != '0 || loop_valid || lock_valid || dma_valid) begin
          $fatal(1, "cycle %0d: merge active in reset", cycle);
        end
        // the dump held in the output register is lost with the reset
        for (int lane = 0; lane < Lanes; lane++) begin
          if (expected_loop[lane].size() > 1 || expected_lock[lane].size() > 1
            || expected_dma[lane].size() > 1) begin
            $fatal(1, "more than one dump of lane %0d inside the merge", lane);
          end
          if (expected_loop[lane].size() + expected_lock[lane].size() + expected_dma[lane].size() != 0)
        begin
            lost++;
          end
          expected_loop[lane].delete();
          expected_lock[lane].delete();
          expected_dma[lane].delete();
          passed_over[lane] = 0;
        end
        loop_held = 0;
        lock_held = 0;
        previous_valid = 1'b0;
      end else begin
        // record writer copy, once per dump and never held
        if (dma_valid) begin
          if (!loop_valid || !lock_valid || dma_dump != loop_dump || dma_dump != lock_dump) begin
            $fatal(1, "cycle %0d: record writer copy differs from the held dump", cycle);
          end
          if (previous_valid && previous_out == dma_dump) begin
            $fatal(1, "cycle %0d: record writer offered the same dump twice", cycle);
          end
          receive("record writer", dma_dump, expected_dma);
          previous_out   = dma_dump;
          previous_valid = 1'b1;
        end else if (loop_valid && lock_valid && (!previous_valid || loop_dump != previous_out)) begin
          $fatal(1, "cycle %0d: a dump reached the loop without the record writer", cycle);
        end

        loop_held = (loop_valid && !loop_ready) ? loop_held + 1 : 0;
        lock_held = (lock_valid && !lock_ready) ? lock_held + 1 : 0;
        if (loop_valid && loop_ready) receive("loop", loop_dump, expected_loop);
        if (lock_valid && lock_ready) receive("lock", lock_dump, expected_lock);

        // lanes handing over, round-robin among those waiting
        for (int lane = 0; lane < Lanes; lane++) begin
          if (handed[lane]) begin
            expected_loop[lane].push_back(lane_dump[lane]);
            expected_lock[lane].push_back(lane_dump[lane]);
            expected_dma[lane].push_back(lane_dump[lane]);
            sent[lane]++;
            passed_over[lane] = 0;
          end else if (lane_valid[lane] && lane_ready != '0) begin
            passed_over[lane]++;
            if (passed_over[lane] > worst_passed_over) worst_passed_over = passed_over[lane];
            if (passed_over[lane] >= Lanes) begin
              $fatal(1, "cycle %0d: lane %0d passed over %0d times", cycle, lane,
                     passed_over[lane]);
            end
            checks++;
          end
        end
      end
    end

  // hold time of a dump in the output register
  int unsigned held_for;
  initial begin
    held_for   = 0;
    worst_hold = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || dma_valid) held_for = 0;
      if (rst_n && (loop_valid || lock_valid)) held_for++;
      if (held_for > worst_hold) worst_hold = held_for;
      if (held_for > HoldBound + 1) $fatal(1, "a dump stayed %0d cycles in the merge", held_for);
    end
  end

  initial begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sent[lane] = 0;
      passed_over[lane] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #300 rst_n = 1'b1;

    // heavy backpressure, then light, then a reset in mid-traffic, then full rate
    loop_percent  = 20;
    lock_percent  = 35;
    offer_percent = 80;
    repeat (40_000) @(posedge clk);
    loop_percent  = 90;
    lock_percent  = 70;
    offer_percent = 30;
    repeat (40_000) @(posedge clk);
    #500 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #500 rst_n = 1'b1;
    loop_percent  = 100;
    lock_percent  = 100;
    offer_percent = 100;
    wait (sent[0] == Items && sent[1] == Items && sent[2] == Items && sent[3] == Items
          && sent[4] == Items && sent[5] == Items);
    repeat (100) @(posedge clk);

    for (int lane = 0; lane < Lanes; lane++) begin
      if (expected_loop[lane].size() != 0 || expected_lock[lane].size() != 0
          || expected_dma[lane].size() != 0) begin
        $fatal(1, "lane %0d: dumps not delivered (loop %0d, lock %0d, record writer %0d)", lane,
               expected_loop[lane].size(), expected_lock[lane].size(), expected_dma[lane].size());
      end
    end
    if (lost > 1) $fatal(1, "%0d dumps lost in the reset", lost);
    if (checks == 0) $fatal(1, "nothing checked");
    $display("dumps %0d per lane, %0d checks, %0d lost in the reset", Items, checks, lost);
    $display("worst hold in the output register %0d cycles, worst lane passed over %0d times",
             worst_hold, worst_passed_over);
    $display("PASS");
    $finish;
  end

endmodule
