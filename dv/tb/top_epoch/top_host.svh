  // Host helpers that the epoch and lock scenarios add to the shared bench's own, included in each
  // scenario's block.

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  localparam logic [31:0] RegEpochFirstLo = 32'h210;
  localparam logic [31:0] RegEpochFirstHi = 32'h214;
  localparam logic [31:0] RegEpochPeriod = 32'h218;
  localparam logic [31:0] RegEpochBand1Offset = 32'h21C;
  localparam logic [31:0] RegTrackEpochCompleted = 32'h090;
  localparam logic [31:0] RegTrackEpochDropped = 32'h094;
  localparam logic [31:0] RegTrackEpochBands = 32'h098;

  // ==========================================================================
  // HOST SEQUENCES
  // ==========================================================================
  // A commit that must leave the channel on the given generation.
  task automatic commit_generation(int channel, commit_action_e action, int generation);
    int got;
    commit_channel(channel, action, got, 1000);
    check(8'(got) == 8'(generation), $sformatf("commit of channel %0d: generation %0d, expected %0d",
                                               channel, got, generation));
  endtask

  // ring r at its own base and size
  task automatic ring_place(int r, logic [63:0] base, int log2_bytes);
    logic [31:0] data;
    wr(ring_reg(r, RegRingBaseLo), base[31:0]);
    wr(ring_reg(r, RegRingBaseHi), base[63:32]);
    wr(ring_reg(r, RegRingSize), 32'(log2_bytes));
    wr(ring_reg(r, RegRingCtrl), 32'h1);
    rd(ring_reg(r, RegRingStatus), data);
    check(data[1:0] == 2'd1, $sformatf("ring %0d status %h after enable", r, data));
  endtask

  // ==========================================================================
  // DUMP RECORDS
  // ==========================================================================
  function automatic bit same_dump(dump_t got, dump_t want);
    if (got.channel != want.channel || got.generation != want.generation || got.mode != want.mode) return 1'b0;
    if (got.index != want.index || got.dump_count[7:0] != want.dump_count[7:0]) return 1'b0;
    if (got.flags != want.flags) return 1'b0;
    for (int t = 0; t < Taps; t++) if (got.acc[t] != want.acc[t]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string dump_text(dump_t d);
    return $sformatf("ch %0d gen %0d mode %0d index %0d count %0d flags %p P (%0d, %0d) N (%0d, %0d)", d.channel,
                     d.generation, d.mode, d.index, d.dump_count[7:0], d.flags, d.acc[TapPrompt].i,
                     d.acc[TapPrompt].q, d.acc[TapNoise].i, d.acc[TapNoise].q);
  endfunction
