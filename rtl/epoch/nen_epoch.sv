// Epoch gatherer: collects the channel entries of each measurement epoch in two buffers and writes the set out.
module nen_epoch
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type latch_t = epoch_latch_t,
    parameter type rec_t = record_t,
    localparam int unsigned Bands = CFG.bands,
    localparam int unsigned Lanes = CFG.bands * CFG.lanes_per_band,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // lanes
    input  logic          [   Lanes-1:0] latch_valid_i,
    output logic          [   Lanes-1:0] latch_ready_o,
    input  latch_t        [   Lanes-1:0] latch_i,
    // time base
    input  epoch_sched_t                 epoch_i,
    output logic                         offer_hold_o,
    input  epoch_entry_t  [   Bands-1:0] entry_i,
    input  epoch_skew_t                  skew_i,
    input  logic                         epoch_commit_i,
    input  logic          [   Bands-1:0] time_lost_i,
    // lock unit
    input  logic          [Channels-1:0] locked_i,
    // measurement ring
    /* verilator lint_off UNUSEDSIGNAL */  // base, pointer bits below a record and counters
    input  ring_cfg_t                    ring_cfg_i,
    input  ring_status_t                 ring_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output rec_t                         rec_o,
    output epoch_status_t                status_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);
  localparam int unsigned ChannelsPerBand = Channels / Bands;
  localparam int unsigned LaneIndexWidth = $clog2(Lanes);
  localparam int unsigned SetRecords = Channels + 1;
  // Records of the ring taken but not yet published (16 staged, four bursts of four) and 16 event records.
  localparam int unsigned RingReserve = 48;
  localparam int unsigned RoomNeeded = SetRecords + RingReserve;

  typedef logic [ChannelIndexWidth-1:0] channel_index_t;

  // OUT OF RESET
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // INTAKE
  // One entry per cycle, round-robin among the lanes. Entries of no open epoch are taken and dropped.
  logic   [         Lanes-1:0] grant;
  logic   [LaneIndexWidth-1:0] grant_index;
  logic                        in_valid_q;
  latch_t                      in_q;

  nen_arb_rr #(
      .N(Lanes)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (latch_valid_i & {Lanes{live_q}}),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign latch_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_q <= '0;
    end else begin
      in_valid_q <= (grant != '0);
      if (grant != '0) begin
        in_q <= latch_i[grant_index];
      end
    end
  end

  // BUFFER STATE
  logic           [Buffers-1:0] busy_q;  // holds an epoch, open or being written out
  logic           [Buffers-1:0] open_q;  // still taking entries
  logic           [Buffers-1:0] stale_q;  // epoch of a schedule before the latest commit
  logic           [Buffers-1:0] skew_stale_q;  // stale_q one cycle later
  logic                         oldest_q;
  epoch_buf_t     [Buffers-1:0] buf_q;
  logic           [  Bands-1:0] band_absent_q;
  logic                         sched_valid_q;
  logic                         current_valid_q;  // the presented epoch holds a buffer
  logic                         current_q;
  logic           [Buffers-1:0] current_mask;
  logic                         offer_hold_q;
  logic           [Buffers-1:0] full;
  logic           [Buffers-1:0] match;
  logic           [Buffers-1:0] cut_now;
  logic                         in_band;
  channel_index_t               in_channel;
  logic                         epoch_new;
  logic                         free_slot;
  logic                         free_index;

  assign in_channel = channel_index_t'(in_q.channel);
  assign in_band = (in_channel >= channel_index_t'(ChannelsPerBand));
  assign epoch_new = epoch_i.valid && !sched_valid_q;
  assign free_slot = (busy_q != '1);
  assign free_index = busy_q[0];
  assign current_mask = (current_valid_q && epoch_i.valid) ? Buffers'(1) << current_q : '0;

  // While a buffer of an earlier schedule is busy, entries go only to such buffers. An epoch of the new schedule
  // can repeat the number and indices of an older open one, and no lane is offered it before that buffer is free.
  logic older_busy;

  assign older_busy = (busy_q & stale_q) != '0;

  for (genvar p = 0; p < Buffers; p++) begin : g_match
    logic index_hit;
    logic [Channels-1:0] absent_mask;

    assign index_hit = in_band ? (in_q.index == buf_q[p].band1_index) :
        (in_q.index == buf_q[p].band0_index);
    assign match[p] = in_valid_q && open_q[p] && (in_q.epoch == buf_q[p].number) && index_hit &&
        !buf_q[p].lost[in_band] && !buf_q[p].cut && !buf_q[p].have[in_q.channel] &&
        (stale_q[p] || !older_busy);
    assign absent_mask = {{ChannelsPerBand{buf_q[p].lost[1]}}, {ChannelsPerBand{buf_q[p].lost[0]}}} |
        {Channels{buf_q[p].cut}};
    assign full[p] = open_q[p] && ((buf_q[p].have[Channels-1:0] | absent_mask) == '1);
    // An epoch commit cuts short the buffer that the epoch still being handed to the lanes took, and
    // not every buffer of its number, because numbers restart at each commit. An epoch opened in the
    // commit's cycle is cut at its opening (below).
    assign cut_now[p] = epoch_commit_i && open_q[p] && current_mask[p];
  end

  // STROBE TARGETS
  // The time base numbers its strobes from zero again after each commit, so a strobe goes only to a buffer of the
  // schedule that sent it. The last entry strobe of a schedule arrives at the latest in the commit's cycle, and
  // its skew one cycle later, when the epoch opened in the commit's cycle can take it too.
  logic [Buffers-1:0] entry_taker;
  logic [Buffers-1:0] skew_taker;

  assign entry_taker = busy_q & open_q & ~stale_q;
  assign skew_taker  = busy_q & open_q & ~skew_stale_q;

  // RAM BANKS
  logic                         read;
  logic                         read_bank;
  channel_index_t               read_addr;
  epoch_slot_t    [Buffers-1:0] rdata;
  epoch_slot_t                  slot;
  logic           [Buffers-1:0] write_q;
  channel_index_t               write_channel_q;
  epoch_slot_t                  write_slot_q;

  always_comb begin
    slot = '0;
    slot.locked = locked_i[in_channel];
    slot.kind = in_q.kind;
    slot.generation = in_q.generation;
    slot.mode = in_q.mode;
    slot.code_frac = in_q.code_frac;
    slot.code_chip = in_q.code_chip;
    slot.code_epoch = in_q.code_epoch;
    slot.carr_phase = in_q.carr_phase;
    slot.carr_whole = in_q.carr_whole;
    slot.dump_count = in_q.dump_count;
    slot.flags = in_q.flags;
  end

  // An entry reaches its RAM one cycle after the match from a register, because the wrapper
  // loads its macro inputs on the falling edge and locked_i would otherwise pass the channel
  // multiplexer in half a period. The lock bit is still taken in the match cycle. The record
  // writer reads a set no earlier than two cycles after its start, which is after this write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= match;
    end
  end

  always_ff @(posedge clk_i) begin
    if (match != '0) begin
      write_channel_q <= in_channel;
      write_slot_q <= slot;
    end
  end

  for (genvar p = 0; p < Buffers; p++) begin : g_bank
    logic write;
    logic bank_read;

    assign write = write_q[p];
    assign bank_read = read && (read_bank == 1'(p));

    nen_ram_sp #(
        .WORDS (Channels),
        .data_t(epoch_slot_t)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write || bank_read),
        .we_i   (write),
        .addr_i (write ? write_channel_q : read_addr),
        .wdata_i(write_slot_q),
        .rdata_o(rdata[p])
    );
  end

  // RING ROOM
  // Free records of the measurement ring from its published write pointer, in three stages.
  logic [RingPtrWidth-1:0] ring_diff_q;
  logic [RingPtrWidth-1:0] ring_mask_q;
  logic                    ring_running_q;
  /* verilator lint_off UNUSEDSIGNAL */  // bytes within a record
  logic [RingPtrWidth-1:0] ring_free_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    ring_running_free_q;
  logic                    room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_diff_q <= '0;
      ring_mask_q <= '0;
      ring_running_q <= 1'b0;
      ring_free_q <= '0;
      ring_running_free_q <= 1'b0;
      room_q <= 1'b0;
    end else begin
      ring_diff_q <= ring_cfg_i.rd_ptr - ring_status_i.wr_ptr;
      ring_mask_q <= RingPtrWidth'((64'd1 << ring_cfg_i.size_log2) - 1);
      ring_running_q <= ring_cfg_i.enable && (ring_status_i.state == RingRunning);
      ring_free_q <= (ring_diff_q - RingPtrWidth'(64)) & ring_mask_q;
      ring_running_free_q <= ring_running_q;
      room_q <= ring_running_free_q &&
          (ring_free_q[RingPtrWidth-1:RecordBytesLog2] >= (RingPtrWidth - RecordBytesLog2)'(RoomNeeded));
    end
  end

  // RECORD WRITER
  logic emit_busy;
  logic emit_done;
  logic emit_start;
  logic emit_bank_q;
  logic drop_full;

  assign emit_start = !emit_busy && !emit_done && full[oldest_q] && room_q;
  assign drop_full  = !emit_busy && !emit_done && full[oldest_q] && !room_q;

  nen_epoch_emit #(
      .CFG  (CFG),
      .rec_t(rec_t)
  ) u_emit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (emit_start),
      .bank_i     (oldest_q),
      .epoch_i    (buf_q[emit_busy?emit_bank_q : oldest_q]),
      .busy_o     (emit_busy),
      .done_o     (emit_done),
      .read_o     (read),
      .read_bank_o(read_bank),
      .read_addr_o(read_addr),
      .rdata_i    (rdata),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_o      (rec_o)
  );

  // BUFFERS
  logic [Buffers-1:0] release_buf;
  logic               drop_new;

  always_comb begin
    release_buf = '0;
    if (emit_done) begin
      release_buf[emit_bank_q] = 1'b1;
    end
    if (drop_full) begin
      release_buf[oldest_q] = 1'b1;
    end
  end

  assign drop_new = epoch_new && !free_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      open_q <= '0;
      stale_q <= '0;
      skew_stale_q <= '0;
      oldest_q <= 1'b0;
      buf_q <= '0;
      band_absent_q <= '0;
      sched_valid_q <= 1'b0;
      current_valid_q <= 1'b0;
      current_q <= 1'b0;
      offer_hold_q <= 1'b0;
      emit_bank_q <= 1'b0;
    end else begin
      sched_valid_q <= epoch_i.valid;
      offer_hold_q  <= (busy_q & ~current_mask) != '0;
      if (!epoch_i.valid || drop_new) begin
        current_valid_q <= 1'b0;
      end else if (epoch_new) begin
        current_valid_q <= 1'b1;
        current_q <= free_index;
      end
      band_absent_q <= (band_absent_q & ~{Bands{epoch_commit_i}}) | time_lost_i;

      if (emit_start) begin
        emit_bank_q <= oldest_q;
        open_q[oldest_q] <= 1'b0;
      end

      for (int p = 0; p < Buffers; p++) begin
        // entries
        if (match[p]) begin
          buf_q[p].have[in_q.channel] <= 1'b1;
          if (in_q.kind == LatchPresent) begin
            buf_q[p].present <= buf_q[p].present + 1'b1;
            buf_q[p].damage <= buf_q[p].damage |
                {in_q.flags.blanked, in_q.flags.overrun, in_q.flags.overflow, in_q.flags.gap};
            if (!in_q.flags.valid) begin
              buf_q[p].invalid <= buf_q[p].invalid + 1'b1;
            end
          end
        end

        // entry times and skew of the band samples
        for (int b = 0; b < Bands; b++) begin
          if (entry_taker[p] && entry_i[b].valid && entry_i[b].number == buf_q[p].number) begin
            buf_q[p].measured[b] <= 1'b1;
            buf_q[p].damaged[b]  <= entry_i[b].damaged;
            if (b == 0) begin
              buf_q[p].band0_at <= entry_i[b].at;
            end else begin
              buf_q[p].band1_at <= entry_i[b].at;
            end
          end
        end
        if (skew_taker[p] && skew_i.valid && skew_i.number == buf_q[p].number) begin
          buf_q[p].skew_known <= 1'b1;
          buf_q[p].skew <= skew_i.skew;
        end

        skew_stale_q[p] <= stale_q[p];
        if (epoch_commit_i) begin
          stale_q[p] <= 1'b1;
        end

        // band resets and schedule commits complete the open epochs
        if (open_q[p]) begin
          buf_q[p].lost <= buf_q[p].lost | time_lost_i;
          if (cut_now[p]) begin
            buf_q[p].cut <= 1'b1;
          end
        end

        if (release_buf[p]) begin
          busy_q[p] <= 1'b0;
          open_q[p] <= 1'b0;
        end
      end

      // a new epoch takes the free buffer
      if (epoch_new && free_slot) begin
        busy_q[free_index] <= 1'b1;
        open_q[free_index] <= 1'b1;
        buf_q[free_index] <= '0;
        buf_q[free_index].number <= epoch_i.number;
        buf_q[free_index].band0_index <= epoch_i.band0_index;
        buf_q[free_index].band1_index <= epoch_i.band1_index;
        // The epoch presented in a commit's cycle belongs to the schedule before it: it keeps the band
        // absence and is cut short like any epoch still being handed to the lanes.
        buf_q[free_index].lost <= band_absent_q | time_lost_i;
        buf_q[free_index].cut <= epoch_commit_i;
        stale_q[free_index] <= epoch_commit_i;
        skew_stale_q[free_index] <= 1'b0;
      end

      // the oldest pointer follows the buffer that will complete next
      if (release_buf[oldest_q]) begin
        oldest_q <= !oldest_q;
      end else if (!busy_q[oldest_q] && epoch_new && free_slot) begin
        oldest_q <= free_index;
      end
    end
  end

  // OFFER HOLD
  // A lane and its crossing slice can queue several epochs, and each epoch takes a buffer when it is presented.
  // The presented epoch is held back from the lanes while the other buffer is still busy, so the next epoch always
  // finds a free buffer unless the schedule was committed again.
  assign offer_hold_o = offer_hold_q;

  // STATUS
  logic [31:0] completed_q;
  logic [31:0] dropped_q;
  logic        drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
      dropped_q <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_new || drop_full;
      if (emit_done) begin
        completed_q <= completed_q + 1'b1;
      end
      dropped_q <= dropped_q + 32'(drop_new) + 32'(drop_full);
    end
  end

  always_comb begin
    status_o = '0;
    status_o.completed = completed_q;
    status_o.dropped = dropped_q;
    status_o.band_absent = MaxBands'(band_absent_q);
    status_o.drop = drop_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    if (Channels > EpochChannels || Channels % Bands != 0) begin
      $fatal(1, "nen_epoch: %0d channels do not fit the entry map of %0d", Channels, EpochChannels);
    end
  end

  ChannelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> 32'(in_q.channel) < Channels);

  OneMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match));

  OpenIsBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q & ~busy_q) == '0);

  WriterOnBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit_busy |-> busy_q[emit_bank_q] && !open_q[emit_bank_q]);

  NoWriteToReadBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read && (write_q != '0) |-> !write_q[read_bank]);

  WriteFollowsMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) match != '0 |=> write_q == $past(
      match
  ) && write_channel_q == $past(
      in_channel
  ));

  WriteAheadOfWriter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q != '0 |-> (write_q & ~busy_q) == '0 && !(emit_busy && write_q[emit_bank_q]));

  // A commit cuts the buffer that holds the epoch presented in its cycle, and no other.
  logic                                 commit_seen_q;
  logic          [EpochNumberWidth-1:0] commit_number_q;
  sample_index_t                        commit_index_q;
  logic          [         Buffers-1:0] cut_seen_q;
  logic          [         Buffers-1:0] busy_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seen_q   <= 1'b0;
      commit_number_q <= '0;
      commit_index_q  <= '0;
      cut_seen_q      <= '0;
      busy_seen_q     <= '0;
    end else begin
      commit_seen_q   <= epoch_commit_i && epoch_i.valid;
      commit_number_q <= epoch_i.number;
      commit_index_q  <= epoch_i.band0_index;
      busy_seen_q     <= busy_q;
      for (int p = 0; p < Buffers; p++) begin
        cut_seen_q[p] <= buf_q[p].cut;
      end
    end
  end

  for (genvar p = 0; p < Buffers; p++) begin : g_cut_sva
    CommitCutsOpening :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_seen_q && busy_q[p] && !busy_seen_q[p] |-> buf_q[p].cut);

    CutOnlyPresented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        buf_q[p].cut && !cut_seen_q[p] |-> commit_seen_q && buf_q[p].number == commit_number_q &&
        buf_q[p].band0_index == commit_index_q);
  end

  // The strobe targets above rely on the time base sending no entry strobe in the cycle after a commit
  // and no skew strobe in the second.
  logic commit_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_past_q <= 1'b0;
    end else begin
      commit_past_q <= epoch_commit_i;
    end
  end

  for (genvar b = 0; b < Bands; b++) begin : g_entry_sva
    NoEntryAfterCommit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_past_q |-> !entry_i[b].valid);
  end

  NoSkewAfterCommit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_past_q |=> !skew_i.valid);

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_sva
    LatchHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        latch_valid_i[l] && !latch_ready_o[l] |=> latch_valid_i[l] && $stable(
        latch_i[l]
    ));
  end

  // COVER POINTS
  CoverLatchOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && in_q.kind == LatchPresent && in_q.flags.overflow);

  CoverBand0ResetEpochOpen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) time_lost_i[0] && open_q != '0);

  CoverBand1ResetEpochOpen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) time_lost_i[Bands-1] && open_q != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
