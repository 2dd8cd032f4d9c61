// Sample ring with every reader at full rate and the writer 100 ppm fast, release, overrun, flush and reset.
module tb_smem_ring;

  import nen_pkg::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int unsigned Readers = CFG.lanes_per_band + 1;
  localparam int unsigned Acq = Readers - 1;
  localparam int unsigned Slots = CFG.ring_blocks;
  localparam int unsigned PopPeriod = 16;  // a lane at full rate
  localparam longint unsigned RateNum = 10000;  // one sample per 7.9992 cycles
  localparam longint unsigned RateDen = 79992;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_valid = 1'b0;
  fe_sample_t fe;
  band_gen_t band_gen = '0;
  logic flush = 1'b0;
  ring_rd_req_t rd_req[Readers];
  ring_rd_rsp_t rd_rsp[Readers];
  logic published_valid;
  block_num_t published_block;
  logic release_valid;
  block_num_t release_block;
  logic hold_valid;
  block_num_t hold_block;
  logic overrun;
  smem_status_t status;

  always #1302ps clk = ~clk;

  nen_smem #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fe_valid_i       (fe_valid),
      .fe_i             (fe),
      .band_gen_i       (band_gen),
      .flush_i          (flush),
      .rd_req_i         (rd_req),
      .rd_rsp_o         (rd_rsp),
      .published_valid_o(published_valid),
      .published_block_o(published_block),
      .release_valid_i  (release_valid),
      .release_block_i  (release_block),
      .hold_valid_i     (hold_valid),
      .hold_block_i     (hold_block),
      .overrun_o        (overrun),
      .status_o         (status)
  );

  // CHECKS
  int unsigned checks;
  longint unsigned cycle;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 64'd4_000_000) $fatal(1, "watchdog");
  end

  // SAMPLE SOURCE
  function automatic logic [31:0] mix(longint unsigned k);
    logic [63:0] x;
    x = k * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic fe_sample_t sample_of(longint unsigned k);
    fe_sample_t s;
    logic [31:0] h;
    h = mix(k);
    s = '0;
    s.index = k;
    s.gap = (h[31:20] % 211) == 0;
    s.overflow = !s.gap && (h[31:20] % 307) == 0;
    s.blanked = !s.gap && !s.overflow && (h[31:20] % 401) == 0;
    s.sample = (s.gap || s.overflow || s.blanked) ? '0 : sample_t'(h[7:0]);
    return s;
  endfunction

  // RING MODEL
  // What the testbench knows about each block it wrote: slot occupancy, counts and generation.
  typedef enum {
    SlotEmpty,
    SlotWriting,
    SlotComplete
  } slot_state_e;
  slot_state_e slot_state[Slots];
  longint unsigned slot_block[Slots];
  longint unsigned lost_at[longint unsigned];  // cycle a block left the ring
  int unsigned block_gaps[longint unsigned];
  int unsigned block_overflows[longint unsigned];
  int unsigned block_blanks[longint unsigned];
  band_gen_t block_gen[longint unsigned];
  longint unsigned newest_complete;
  bit newest_valid;
  int unsigned expected_overruns;
  int unsigned overrun_pulses;
  longint unsigned overrun_due[$];

  function automatic void ring_clear();
    for (int s = 0; s < Slots; s++) begin
      if (slot_state[s] != SlotEmpty) lost_at[slot_block[s]] = cycle;
      slot_state[s] = SlotEmpty;
    end
    newest_valid = 1'b0;
  endfunction

  longint unsigned next_index;
  longint unsigned first_block;  // first block written since the last restart
  longint unsigned rate_acc;
  bit source_on;
  bit write_done_pending;
  longint unsigned write_done_block;

  // Checked on the falling edge, when the cycle count and the pulse are both settled.
  always @(negedge clk) begin
    if (rst_n && overrun) begin
      overrun_pulses++;
      check(overrun_due.size() != 0 && overrun_due[0] == cycle, "overrun pulse not expected now");
      void'(overrun_due.pop_front());
    end
  end

  // The source drives on the falling edge and updates the model for the rising edge that takes it.
  always @(negedge clk) begin
    fe_valid = 1'b0;
    if (write_done_pending) begin
      write_done_pending = 1'b0;
      slot_state[write_done_block%Slots] = SlotComplete;
      newest_complete = write_done_block;
      newest_valid = 1'b1;
    end
    if (rst_n && source_on) begin
      rate_acc += RateNum;
      if (rate_acc >= RateDen) begin
        longint unsigned b;
        int unsigned s;
        rate_acc -= RateDen;
        fe = sample_of(next_index);
        fe_valid = 1'b1;
        b = next_index >> 9;
        s = int'(b % Slots);
        if (next_index[8:0] == 0) begin
          if (!newest_valid && slot_state[s] == SlotEmpty) first_block = b;
          if (slot_state[s] != SlotEmpty) begin
            if ((release_valid && 64'(release_block) <= slot_block[s]) ||
                (hold_valid && 64'(hold_block) <= slot_block[s])) begin
              expected_overruns++;
              overrun_due.push_back(cycle + 3);  // the pulse is three cycles after the sample
            end
            lost_at[slot_block[s]] = cycle;
          end
          slot_state[s] = SlotWriting;
          slot_block[s] = b;
          block_gaps[b] = 0;
          block_overflows[b] = 0;
          block_blanks[b] = 0;
          block_gen[b] = band_gen;
        end
        if (fe.gap) block_gaps[b]++;
        if (fe.overflow) block_overflows[b]++;
        if (fe.blanked) block_blanks[b]++;
        if (next_index[8:0] == 511) begin
          // complete in the cycle of its last write, readable from the cycle after it
          write_done_pending = 1'b1;
          write_done_block   = b;
        end
        next_index++;
      end
    end
  end

  // READERS
  longint unsigned pops[Readers];
  longint unsigned starved[Readers];
  longint unsigned flagged_words[Readers];
  int unsigned max_wait[Readers];
  bit stall[Readers];
  bit reader_on;

  function automatic void check_word(int r, longint unsigned block, int word, ring_rd_rsp_t rsp,
                                     bit must_flag, bit must_pass);
    check(rsp.addr.block == block_num_t'(block) && rsp.addr.word == 4'(word), $sformatf(
          "reader %0d word address %0d:%0d, expected %0d:%0d",
          r,
          rsp.addr.block,
          rsp.addr.word,
          block,
          word
          ));
    if (must_flag)
      check(rsp.flags.overrun, $sformatf("reader %0d block %0d word %0d not flagged", r, block, word
            ));
    if (must_pass)
      check(!rsp.flags.overrun, $sformatf("reader %0d block %0d word %0d flagged", r, block, word));
    if (rsp.flags.overrun) begin
      flagged_words[r]++;
      return;
    end
    for (int k = 0; k < RingWordSamples; k++) begin
      fe_sample_t s;
      s = sample_of(block * 512 + longint'(word) * 32 + k);
      check(rsp.data[8*k+:8] == s.sample, $sformatf(
            "reader %0d block %0d word %0d sample %0d", r, block, word, k));
    end
    check(
        rsp.flags.gap == (block_gaps[block] != 0) && rsp.flags.overflow == (block_overflows[block] != 0)
          && rsp.flags.blanked == (block_blanks[block] != 0) && rsp.flags.band_gen == block_gen[block],
        $sformatf("reader %0d block %0d flags", r, block));
  endfunction

  // One stream at full rate. A word is read only after the word two before it was popped, so a
  // word whose block left the ring before that pop must come back flagged.
  task automatic stream(int r, longint unsigned block, int first_word, int stall_after);
    longint unsigned pop_cycle[16];
    longint unsigned start_cycle;
    longint unsigned due;
    int waited;
    @(negedge clk);
    rd_req[r].start = 1'b1;
    rd_req[r].addr = '{block: block_num_t'(block), word: 4'(first_word)};
    start_cycle = cycle;
    @(negedge clk);
    rd_req[r].start = 1'b0;
    due = cycle;
    for (int w = first_word; w < 16; w++) begin
      bit valid_block;
      bit must_flag;
      longint unsigned read_after;
      if (w - first_word == stall_after) begin
        wait (!stall[r]);
        @(negedge clk);
        due = cycle;
      end
      while (cycle < due) @(negedge clk);
      waited = 0;
      while (!rd_rsp[r].valid) begin
        @(negedge clk);
        waited++;
      end
      if (w != first_word && waited != 0) starved[r]++;
      if (w == first_word && waited > max_wait[r]) max_wait[r] = waited;
      read_after  = (w - first_word >= 2) ? pop_cycle[w-2] : start_cycle;
      valid_block = slot_state[block%Slots] == SlotComplete && slot_block[block%Slots] == block;
      must_flag   = lost_at.exists(block) && lost_at[block] < read_after;
      check_word(r, block, w, rd_rsp[r], must_flag, valid_block);
      rd_req[r].pop = 1'b1;
      pop_cycle[w]  = cycle;
      pops[r]++;
      @(negedge clk);
      rd_req[r].pop = 1'b0;
      due = pop_cycle[w] + PopPeriod;
    end
  endtask

  // Readers pick a recent published block and a random first word, and stream without pause.
  task automatic reader(int r);
    forever begin
      longint unsigned block;
      wait (reader_on && newest_valid);
      block = newest_complete - longint'($urandom_range(0, 3));
      if (block < first_block) block = first_block;
      stream(r, block, int'($urandom_range(0, 15)), 99);
    end
  endtask

  task automatic start_readers();
    fork
      reader(0);
      reader(1);
      reader(2);
      reader(3);
    join_none
  endtask

  // OCCUPANCY
  longint unsigned ram_cycles;
  longint unsigned measured_cycles;
  bit measuring;

  always @(posedge clk) begin
    if (measuring) begin
      measured_cycles++;
      if (dut.ram_req) ram_cycles++;
    end
  end

  // RELEASE AND HOLD
  // In normal running they follow the readers, three blocks behind the newest.
  bit pin_release;
  bit pin_hold;
  longint unsigned pinned_block;

  always @(negedge clk) begin
    release_valid = newest_valid;
    hold_valid = newest_valid;
    release_block = block_num_t'(pin_release ? pinned_block : newest_complete - 3);
    hold_block = block_num_t'(pin_hold ? pinned_block : newest_complete - 3);
  end

  // SCENARIOS
  task automatic blocks(int count);
    longint unsigned target;
    target = next_index + longint'(count) * 512;
    wait (next_index >= target);
  endtask

  task automatic stalled_reader(int r, bit by_hold);
    longint unsigned block;
    int unsigned overruns0;
    overruns0 = expected_overruns;
    wait (newest_valid);
    block = newest_complete;
    pinned_block = block;
    if (by_hold) pin_hold = 1'b1;
    else pin_release = 1'b1;
    stall[r] = 1'b1;
    fork
      stream(r, block, 2, 4);
    join_none
    wait (next_index >= (block + 17) * 512 + 100);
    // blocks X and X + 1 are both still needed when blocks X + 16 and X + 17 take their slots
    check(expected_overruns == overruns0 + 2, "stall overruns the two held slots");
    stall[r] = 1'b0;
    wait fork;
    pin_hold = 1'b0;
    pin_release = 1'b0;
  endtask

  initial begin
    for (int r = 0; r < Readers; r++) rd_req[r] = '0;
    fe = '0;
    next_index = 64'd5000 * 512;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    source_on = 1'b1;
    reader_on = 1'b1;

    // full rate, every reader, measured over 24 blocks
    start_readers();
    blocks(6);
    measuring = 1'b1;
    blocks(24);
    measuring = 1'b0;
    $display("RAM occupancy %.4f of cycles (%0d of %0d)",
             real'(ram_cycles) / real'(measured_cycles), ram_cycles, measured_cycles);
    for (int r = 0; r < Readers; r++) begin
      $display("reader %0d: %0d words, %0d starved, first word after at most %0d cycles", r,
               pops[r], starved[r], max_wait[r] + 2);
      check(starved[r] == 0, $sformatf("reader %0d starved", r));
      check(pops[r] > 24 * 15 * 12, $sformatf("reader %0d below full rate", r));
      check(flagged_words[r] == 0, $sformatf("reader %0d flagged in normal running", r));
      check(max_wait[r] + 2 <= 7, $sformatf("reader %0d first word late", r));
    end
    check(real'(ram_cycles) / real'(measured_cycles) <= 5.0 / 16.0, "RAM occupancy above 5 in 16");
    check(expected_overruns == 0 && status.overruns == '0, "overrun in normal running");

    // a lane held back past the ring, then acquisition
    disable fork;
    reader_on = 1'b0;
    @(negedge clk);
    for (int r = 0; r < Readers; r++) rd_req[r] = '0;
    stalled_reader(0, 1'b0);
    stalled_reader(Acq, 1'b1);
    check(
        status.overruns == FeCountWidth'(expected_overruns) && overrun_pulses == expected_overruns,
        "overrun count");
    reader_on = 1'b1;
    start_readers();
    blocks(3);

    // band flush in mid-traffic, restart at a later block with a new generation
    @(negedge clk);
    flush = 1'b1;
    ring_clear();
    source_on = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    check(!published_valid, "flush clears the published block");
    band_gen   = band_gen + 1'b1;
    next_index = (next_index + 64'd40 * 512) & ~64'd511;
    rate_acc   = 0;
    source_on  = 1'b1;
    blocks(8);
    check(status.flushes == 32'd1, "flush count");

    // core reset in mid-traffic, then a start in the first cycle after it
    disable fork;
    reader_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    for (int r = 0; r < Readers; r++) rd_req[r] = '0;
    source_on = 1'b0;
    ring_clear();
    write_done_pending = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    stream(1, newest_complete, 3, 99);
    check(flagged_words[1] >= 13, "reads after a reset are flagged");
    check(status.overruns == '0 && status.flushes == '0 && !published_valid,
          "reset clears the status");
    next_index = (next_index + 64'd7 * 512) & ~64'd511;
    rate_acc   = 0;
    source_on  = 1'b1;
    reader_on  = 1'b1;
    start_readers();
    blocks(8);
    check(published_valid && 64'(published_block) == newest_complete, "published block");

    $display("flagged words per reader: %0d %0d %0d %0d", flagged_words[0], flagged_words[1],
             flagged_words[2], flagged_words[3]);
    $display("checks %0d", checks);
    if (checks == 0) $fatal(1, "no checks");
    $display("PASS");
    $finish;
  end

endmodule
