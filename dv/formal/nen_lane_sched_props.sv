// Reference state of the lane scheduler's contexts, kept from its ports, and the properties it must meet.
module nen_lane_sched_props
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANES = CFG.lanes_per_band,
    parameter int unsigned CONTEXTS = CFG.contexts_per_lane,
    parameter type block_t = block_num_t,
    parameter type dispatch_t = pass_dispatch_t,
    parameter type done_t = pass_done_t,
    parameter type event_t = ctx_event_t,
    parameter int unsigned RELEASE_LATENCY = 5,  // start event to release output
    parameter int unsigned PUBLISH_LATENCY = 6,  // published valid to release valid
    parameter int unsigned WAIT_BOUND = 2 * (CONTEXTS - 1) + 1  // other passes ahead of a ready context
) (
    input logic clk_i,
    input logic rst_ni,

    input block_t published_block_i,
    input logic   published_valid_i,
    input block_t release_block_o,
    input logic   release_valid_o,

    input dispatch_t [LANES-1:0] dispatch_o,
    input logic      [LANES-1:0] dispatch_valid_o,
    input logic      [LANES-1:0] dispatch_ready_i,
    input done_t     [LANES-1:0] done_i,
    input logic      [LANES-1:0] done_valid_i,
    input event_t    [LANES-1:0] event_i,
    input logic      [LANES-1:0] event_valid_i
);

  localparam int unsigned Total = LANES * CONTEXTS;
  localparam int unsigned RingBlocks = CFG.ring_blocks;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned Top = $bits(block_t) - 1;

  // a comes before b, as serial numbers of the block width
  function automatic logic earlier(block_t a, block_t b);
    block_t difference;
    difference = a - b;
    return difference[Top];
  endfunction

  // REFERENCE STATE
  logic [Total-1:0] enabled_m;
  logic [Total-1:0] in_flight_m;  // accepted by the lane, done not yet seen
  logic [Total-1:0] wait_m;
  logic [Total-1:0] resume_m;
  logic [Total-1:0] void_m;  // pass in flight reads nothing, as a commit overtook it
  logic [Total-1:0] needed_m;
  logic [Total-1:0] ready_m;
  block_t cursor_block_m[Total];
  block_offset_t cursor_offset_m[Total];
  block_t pass_block_m[Total];
  block_offset_t pass_offset_m[Total];
  logic [Total-1:0] pass_resume_m;

  logic [LANES-1:0] held_m;  // offer still waiting from the previous cycle
  logic [LANES-1:0] offer_new;
  logic [LANES-1:0] handshake;
  logic [LANES-1:0] lane_start;
  block_t published_prev_m;
  logic published_valid_prev_m;
  logic [AgeWidth-1:0] published_age_m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_m                 <= '0;
      published_prev_m       <= '0;
      published_valid_prev_m <= 1'b0;
      published_age_m        <= '0;
    end else begin
      held_m                 <= dispatch_valid_o & ~dispatch_ready_i;
      published_prev_m       <= published_block_i;
      published_valid_prev_m <= published_valid_i;
      if (!published_valid_i) begin
        published_age_m <= '0;
      end else if (published_age_m != '1) begin
        published_age_m <= published_age_m + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_state
    assign offer_new[lane]  = dispatch_valid_o[lane] && !held_m[lane];
    assign handshake[lane]  = dispatch_valid_o[lane] && dispatch_ready_i[lane];
    assign lane_start[lane] = event_valid_i[lane] && (event_i[lane].kind == CtxStart);
  end

  for (genvar i = 0; i < Total; i++) begin : g_ctx
    localparam int unsigned Lane = i / CONTEXTS;
    localparam int unsigned Slot = i % CONTEXTS;

    dispatch_t dispatch;
    done_t done;
    event_t event_in;
    logic accepted;
    logic offered;
    logic other_accepted;
    logic done_hit;
    logic start_hit;
    logic stop_hit;
    logic updated_hit;
    logic in_flight_next;
    block_t lag;
    block_t next_block;
    logic published;
    logic in_ring;
    logic left_ring;
    logic release_kept;
    logic oldest;
    logic watched;
    logic ready_prev_m;
    logic resume_prev_m;
    block_t cursor_block_prev_m;
    block_offset_t cursor_offset_prev_m;
    logic [AgeWidth-1:0] age_m;
    logic [CountWidth-1:0] others_m;
    logic done_legal;
    logic aged;

    assign dispatch = dispatch_o[Lane];
    assign done = done_i[Lane];
    assign event_in = event_i[Lane];
    assign accepted = handshake[Lane] && (dispatch.ctx == context_t'(Slot));
    assign offered = offer_new[Lane] && (dispatch.ctx == context_t'(Slot));
    assign other_accepted = handshake[Lane] && (dispatch.ctx != context_t'(Slot));
    assign done_hit = done_valid_i[Lane] && (done.ctx == context_t'(Slot));
    assign start_hit = event_valid_i[Lane] && (event_in.ctx == context_t'(Slot))
                     && (event_in.kind == CtxStart);
    assign stop_hit = event_valid_i[Lane] && (event_in.ctx == context_t'(Slot))
                    && (event_in.kind == CtxStop);
    assign updated_hit = event_valid_i[Lane] && (event_in.ctx == context_t'(Slot))
                       && (event_in.kind == CtxUpdated);
    assign in_flight_next = (in_flight_m[i] && !done_hit) || accepted;

    // position against the published block, as 55-bit serial numbers
    assign lag = published_block_i - cursor_block_m[i];
    assign published = published_valid_i && !lag[Top];
    assign in_ring = published && (lag < block_t'(RingBlocks));
    assign left_ring = published && !in_ring;
    assign next_block = pass_block_m[i] + 1'b1;

    assign needed_m[i] = enabled_m[i] || in_flight_m[i];
    assign ready_m[i] = enabled_m[i] && !in_flight_m[i] && !wait_m[i] && published;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enabled_m[i]         <= 1'b0;
        in_flight_m[i]       <= 1'b0;
        wait_m[i]            <= 1'b0;
        resume_m[i]          <= 1'b0;
        void_m[i]            <= 1'b0;
        cursor_block_m[i]    <= '0;
        cursor_offset_m[i]   <= '0;
        pass_block_m[i]      <= '0;
        pass_offset_m[i]     <= '0;
        pass_resume_m[i]     <= 1'b0;
        ready_prev_m         <= 1'b0;
        resume_prev_m        <= 1'b0;
        cursor_block_prev_m  <= '0;
        cursor_offset_prev_m <= '0;
        age_m                <= '0;
      end else begin
        ready_prev_m         <= ready_m[i];
        resume_prev_m        <= resume_m[i];
        cursor_block_prev_m  <= cursor_block_m[i];
        cursor_offset_prev_m <= cursor_offset_m[i];

        if (accepted) begin
          in_flight_m[i] <= 1'b1;
          pass_block_m[i] <= dispatch.block;
          pass_offset_m[i] <= dispatch.offset;
          pass_resume_m[i] <= dispatch.resume;
          resume_m[i] <= 1'b0;
          void_m[i] <= !enabled_m[i] || wait_m[i] || (dispatch.block != cursor_block_m[i])
                    || (dispatch.offset != cursor_offset_m[i]);
        end

        if (done_hit) begin
          in_flight_m[i]     <= 1'b0;
          void_m[i]          <= 1'b0;
          cursor_block_m[i]  <= done.block;
          cursor_offset_m[i] <= done.offset;
          wait_m[i]          <= done.wait_update && !done.stopped;
          resume_m[i]        <= done.wait_update && !done.stopped;
          if (done.stopped) enabled_m[i] <= 1'b0;
        end

        if (start_hit) begin
          enabled_m[i]       <= 1'b1;
          cursor_block_m[i]  <= event_in.block;
          cursor_offset_m[i] <= '0;
          wait_m[i]          <= 1'b0;
          resume_m[i]        <= 1'b0;
          if (in_flight_next) void_m[i] <= 1'b1;
        end

        if (stop_hit) begin
          enabled_m[i] <= 1'b0;
          wait_m[i]    <= 1'b0;
          resume_m[i]  <= 1'b0;
          if (in_flight_next) void_m[i] <= 1'b1;
        end

        if (updated_hit) begin
          wait_m[i] <= 1'b0;
        end

        if (start_hit) begin
          age_m <= '0;
        end else if (age_m != '1) begin
          age_m <= age_m + 1'b1;
        end
      end
    end

    // WAIT MONITOR
    // Counts the passes that the lane accepts for other contexts while this one is ready, holds the
    // oldest cursor of its lane, and still has its block in the ring. A start on the lane reorders
    // the cursors, so it ends the count.
    always_comb begin
      oldest = 1'b1;
      for (int k = 0; k < CONTEXTS; k++) begin
        if (k != Slot && needed_m[Lane*CONTEXTS+k]) begin
          oldest = oldest && !earlier(cursor_block_m[Lane*CONTEXTS+k], cursor_block_m[i]);
        end
      end
    end

    assign watched = ready_m[i] && oldest && in_ring;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_m <= '0;
      end else if (watched && !lane_start[Lane] && !accepted) begin
        if (other_accepted && others_m != '1) others_m <= others_m + 1'b1;
      end else begin
        others_m <= '0;
      end
    end

    // RELEASE
    assign aged = (age_m >= AgeWidth'(RELEASE_LATENCY))
               && (published_age_m >= AgeWidth'(PUBLISH_LATENCY));
    assign release_kept = release_valid_o && !earlier(cursor_block_m[i], release_block_o);

    // ENVIRONMENT
    // A pass that a commit overtook reads nothing and reports the context as the commit left it, and
    // a resumed pass runs to the end of its block.
    assign done_legal = void_m[i] ?
        (done.stopped == !enabled_m[i] && !done.wait_update && (!enabled_m[i]
         || (done.block == cursor_block_m[i] && done.offset == cursor_offset_m[i])))
      : (done.stopped || (done.wait_update ?
        (!pass_resume_m[i] && done.block == pass_block_m[i] && done.offset >= pass_offset_m[i])
      : (done.block == next_block && done.offset == '0)));

    // The environment rules are assumptions for the proof and checks on the testbench lanes.
`ifdef FORMAL
    e_done_legal :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !done_hit || done_legal);

    e_updated_waits :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !updated_hit || wait_m[i]);
`else
    /* verilator lint_off SYNCASYNCNET */
    DoneLegal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_hit |-> done_legal);

    UpdatedWaits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) updated_hit |-> wait_m[i]);
    /* verilator lint_on SYNCASYNCNET */
`endif

`ifdef FORMAL
    // PROPERTIES, ONE EXPRESSION EACH
    a_no_dispatch_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(accepted && in_flight_m[i]));

    a_offer_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !offered || ready_prev_m);

    a_offer_at_cursor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !offered || (dispatch.block == cursor_block_prev_m
        && dispatch.offset == cursor_offset_prev_m && dispatch.resume == resume_prev_m));

    a_release_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(needed_m[i] && aged) || release_kept || left_ring);

    a_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) others_m <= CountWidth'(WAIT_BOUND));
`endif

`ifndef SYNTHESIS
    // PROPERTIES AS CONCURRENT SVA
    /* verilator lint_off SYNCASYNCNET */
    NoDispatchInFlight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accepted |-> !in_flight_m[i]);

    OfferReady :
    assert property (@(posedge clk_i) disable iff (!rst_ni) offered |-> ready_prev_m);

    OfferAtCursor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offered |-> dispatch.block == cursor_block_prev_m
        && dispatch.offset == cursor_offset_prev_m && dispatch.resume == resume_prev_m);

    ReleaseKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        needed_m[i] && aged |-> release_kept || left_ring);

    WaitBounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watched && other_accepted |-> others_m < CountWidth'(WAIT_BOUND));
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // LANE AND RING ENVIRONMENT
  // The ring publishes one block at a time.
  logic published_legal;
  logic [LANES-1:0] done_known;
  logic [LANES-1:0] event_known;

  assign published_legal = !published_valid_prev_m || (published_valid_i
                         && (published_block_i - published_prev_m) <= block_t'(1));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_env
    assign done_known[lane] = !done_valid_i[lane] || ((done_i[lane].ctx < context_t'(CONTEXTS))
                            && in_flight_m[lane*CONTEXTS+int'(done_i[lane].ctx)]);
    assign event_known[lane] = !event_valid_i[lane] || (event_i[lane].ctx < context_t'(CONTEXTS));
  end

`ifdef FORMAL
  e_done_in_flight :
  assume property (@(posedge clk_i) disable iff (!rst_ni) done_known == '1);

  e_event_in_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni) event_known == '1);

  e_published_step :
  assume property (@(posedge clk_i) disable iff (!rst_ni) published_legal);
`else
  /* verilator lint_off SYNCASYNCNET */
  DoneInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i != '0 |-> done_known == '1);

  EventInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_i != '0 |-> event_known == '1);

  PublishedStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) published_valid_prev_m |-> published_legal);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
