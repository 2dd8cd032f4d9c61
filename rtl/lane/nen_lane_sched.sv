// Pass scheduler of one band's correlator lanes, with the ring release it implies.
module nen_lane_sched
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANES = CFG.lanes_per_band,
    parameter int unsigned CONTEXTS = CFG.contexts_per_lane,
    parameter type block_t = block_num_t,
    parameter type dispatch_t = pass_dispatch_t,
    parameter type done_t = pass_done_t,
    parameter type event_t = ctx_event_t,
    parameter int unsigned LOW_WIDTH = 32  // split of the cursor subtract
) (
    input logic clk_i,
    input logic rst_ni,

    // ring
    input  block_t published_block_i,
    input  logic   published_valid_i,
    output block_t release_block_o,
    output logic   release_valid_o,

    // lanes
    output dispatch_t [LANES-1:0] dispatch_o,
    output logic      [LANES-1:0] dispatch_valid_o,
    input  logic      [LANES-1:0] dispatch_ready_i,
    input  done_t     [LANES-1:0] done_i,
    input  logic      [LANES-1:0] done_valid_i,
    input  event_t    [LANES-1:0] event_i,
    input  logic      [LANES-1:0] event_valid_i
);

  localparam int unsigned Total = LANES * CONTEXTS;
  localparam int unsigned RingBlocks = CFG.ring_blocks;
  localparam int unsigned Levels = RingBlocks + 2;  // ahead, lag 0 to RingBlocks-1, beyond
  localparam int unsigned LevelWidth = $clog2(Levels);
  localparam int unsigned ThermWidth = Levels - 1;
  localparam int unsigned BlockWidth = $bits(block_t);
  localparam int unsigned LowWidth = LOW_WIDTH;
  localparam int unsigned HighWidth = BlockWidth - LowWidth;
  localparam int unsigned IndexWidth = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned SettleWidth = 2;
  localparam logic [SettleWidth-1:0] SettleCycles = SettleWidth'(2);  // cursor to level_q

  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [ThermWidth-1:0] therm_t;
  typedef logic signed [LevelWidth:0] back_t;

  function automatic therm_t therm_of(level_t level);
    therm_t therm;
    for (int j = 0; j < ThermWidth; j++) begin
      therm[j] = (level > level_t'(j));
    end
    return therm;
  endfunction

  // highest lag level minus one, or -1 without any
  function automatic back_t back_of(therm_t therm);
    back_t back;
    back = '1;
    for (int j = 0; j < ThermWidth; j++) begin
      if (therm[j]) back = back_t'(j);
    end
    return back;
  endfunction

  // CONTEXT STATE
  logic [Total-1:0] enabled_q;
  logic [Total-1:0] in_flight_q;  // offered, accepted or running, until its done
  logic [Total-1:0] wait_q;  // stopped at a dump, loop update not yet written
  logic [Total-1:0] resume_q;  // next pass continues after a dump
  logic [SettleWidth-1:0] settle_q[Total];
  block_t cursor_block_q[Total];
  block_offset_t cursor_offset_q[Total];

  logic [Total-1:0] ready;
  logic [Total-1:0] needed;
  logic [Total-1:0] grant_all;

  // PUBLISHED BLOCK PIPELINE
  // Copies follow the lag pipeline so that each stage compares against the block it was built from.
  block_t published_q;
  block_t published_diff_q;
  block_t published_level_q;
  logic published_valid_q;
  logic published_valid_diff_q;
  logic published_valid_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_valid_q       <= 1'b0;
      published_valid_diff_q  <= 1'b0;
      published_valid_level_q <= 1'b0;
    end else begin
      published_valid_q       <= published_valid_i;
      published_valid_diff_q  <= published_valid_q;
      published_valid_level_q <= published_valid_diff_q;
    end
  end

  always_ff @(posedge clk_i) begin
    published_q       <= published_block_i;
    published_diff_q  <= published_q;
    published_level_q <= published_diff_q;
  end

  // LAG LEVEL PER CONTEXT
  // The 55-bit difference is split into a low subtract and a high subtract without the borrow, both
  // in one stage, and the borrow is folded into the classification of the next stage.
  level_t level_q[Total];
  therm_t needed_therm[Total];

  for (genvar i = 0; i < Total; i++) begin : g_level
    logic [LowWidth:0] low_diff;
    logic [LowWidth-1:0] diff_low_q;
    logic diff_borrow_q;
    logic [HighWidth-1:0] diff_high_q;
    logic high_zero;
    logic high_one;
    logic behind_published;
    logic fits_low;
    logic within_ring;
    level_t level;

    assign low_diff = {1'b0, published_q[LowWidth-1:0]} - {1'b0, cursor_block_q[i][LowWidth-1:0]};

    always_ff @(posedge clk_i) begin
      diff_low_q <= low_diff[LowWidth-1:0];
      diff_borrow_q <= low_diff[LowWidth];
      diff_high_q <= published_q[BlockWidth-1:LowWidth] - cursor_block_q[i][BlockWidth-1:LowWidth];
    end

    // classify the difference
    assign high_zero = (diff_high_q == '0);
    assign high_one = (diff_high_q == HighWidth'(1));
    assign behind_published = !diff_high_q[HighWidth-1] && !(high_zero && diff_borrow_q);
    assign fits_low = (high_zero && !diff_borrow_q) || (high_one && diff_borrow_q);
    assign within_ring = fits_low && (diff_low_q < LowWidth'(RingBlocks));

    always_comb begin
      if (!published_valid_diff_q || !behind_published) begin
        level = '0;
      end else if (within_ring) begin
        level = level_t'(diff_low_q) + level_t'(1);
      end else begin
        level = level_t'(Levels - 1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[i] <= '0;
      end else begin
        level_q[i] <= level;
      end
    end

    assign needed_therm[i] = needed[i] ? therm_of(level_q[i]) : '0;
  end

  // READY AND NEEDED
  for (genvar i = 0; i < Total; i++) begin : g_ready
    assign ready[i] = enabled_q[i] && !in_flight_q[i] && !wait_q[i] && (settle_q[i] == '0)
                    && (level_q[i] != '0) && published_valid_q;
    assign needed[i] = enabled_q[i] || in_flight_q[i];
  end

  // SELECTION AND DISPATCH PER LANE
  // Resuming contexts form one class and the rest another. Within the chosen class the highest lag
  // level wins, and each class has its own round-robin pointer among equal levels.
  dispatch_t [LANES-1:0] dispatch_q;
  logic [LANES-1:0] dispatch_valid_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned Base = lane * CONTEXTS;

    logic [CONTEXTS-1:0] lane_ready;
    logic [CONTEXTS-1:0] lane_resume;
    logic [CONTEXTS-1:0] candidates;
    logic [CONTEXTS-1:0] oldest;
    logic [CONTEXTS-1:0] request_resume;
    logic [CONTEXTS-1:0] request_normal;
    logic [CONTEXTS-1:0] grant_resume;
    logic [CONTEXTS-1:0] grant_normal;
    logic [CONTEXTS-1:0] grant;
    logic [IndexWidth-1:0] index_resume;
    logic [IndexWidth-1:0] index_normal;
    logic [IndexWidth-1:0] index;
    therm_t candidate_therm[CONTEXTS];
    therm_t therm_any;
    therm_t therm_top;
    logic any_resume;
    logic load;
    dispatch_t next_dispatch;

    assign lane_ready  = ready[Base+:CONTEXTS];
    assign lane_resume = lane_ready & resume_q[Base+:CONTEXTS];
    assign any_resume  = (lane_resume != '0);
    assign candidates  = any_resume ? lane_resume : lane_ready;

    // oldest cursor among the candidates
    always_comb begin
      therm_any = '0;
      for (int k = 0; k < CONTEXTS; k++) begin
        candidate_therm[k] = candidates[k] ? therm_of(level_q[Base+k]) : '0;
        therm_any = therm_any | candidate_therm[k];
      end
      therm_top = therm_any & ~(therm_any >> 1);
      for (int k = 0; k < CONTEXTS; k++) begin
        oldest[k] = candidates[k] && ((candidate_therm[k] & therm_top) != '0);
      end
    end

    // The arbiters move their pointers on every grant, so they see requests only when the output
    // register takes a new pass.
    assign load = !dispatch_valid_q[lane] || dispatch_ready_i[lane];
    assign request_resume = (load && any_resume) ? oldest : '0;
    assign request_normal = (load && !any_resume) ? oldest : '0;

    nen_arb_rr #(
        .N(CONTEXTS)
    ) u_arb_resume (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request_resume),
        .grant_o      (grant_resume),
        .grant_index_o(index_resume)
    );

    nen_arb_rr #(
        .N(CONTEXTS)
    ) u_arb_normal (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request_normal),
        .grant_o      (grant_normal),
        .grant_index_o(index_normal)
    );

    assign grant = grant_resume | grant_normal;
    assign grant_all[Base+:CONTEXTS] = grant;

    assign index = any_resume ? index_resume : index_normal;

    always_comb begin
      next_dispatch        = '0;
      next_dispatch.ctx    = context_t'(index);
      next_dispatch.block  = cursor_block_q[Base+int'(index)];
      next_dispatch.offset = cursor_offset_q[Base+int'(index)];
      next_dispatch.resume = any_resume;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dispatch_valid_q[lane] <= 1'b0;
      end else if (load) begin
        dispatch_valid_q[lane] <= (grant != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (load && (grant != '0)) begin
        dispatch_q[lane] <= next_dispatch;
      end
    end
  end

  assign dispatch_o = dispatch_q;
  assign dispatch_valid_o = dispatch_valid_q;

  // CONTEXT UPDATES
  // A grant, a done and an event may meet in one cycle. They apply in that order, so an event
  // overrides the done that the lane issued in the same cycle.
  for (genvar i = 0; i < Total; i++) begin : g_ctx
    localparam int unsigned Lane = i / CONTEXTS;
    localparam int unsigned Slot = i % CONTEXTS;

    logic   done_hit;
    logic   event_hit;
    done_t  done;
    event_t event_in;

    assign done = done_i[Lane];
    assign event_in = event_i[Lane];
    assign done_hit = done_valid_i[Lane] && (done.ctx == context_t'(Slot));
    assign event_hit = event_valid_i[Lane] && (event_in.ctx == context_t'(Slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enabled_q[i]       <= 1'b0;
        in_flight_q[i]     <= 1'b0;
        wait_q[i]          <= 1'b0;
        resume_q[i]        <= 1'b0;
        settle_q[i]        <= '0;
        cursor_block_q[i]  <= '0;
        cursor_offset_q[i] <= '0;
      end else begin
        if (settle_q[i] != '0) begin
          settle_q[i] <= settle_q[i] - 1'b1;
        end

        if (grant_all[i]) begin
          in_flight_q[i] <= 1'b1;
          resume_q[i]    <= 1'b0;
        end

        if (done_hit) begin
          in_flight_q[i]     <= 1'b0;
          cursor_block_q[i]  <= done.block;
          cursor_offset_q[i] <= done.offset;
          wait_q[i]          <= done.wait_update && !done.stopped;
          resume_q[i]        <= done.wait_update && !done.stopped;
          settle_q[i]        <= SettleCycles;
          if (done.stopped) begin
            enabled_q[i] <= 1'b0;
          end
        end

        if (event_hit) begin
          unique case (event_in.kind)
            CtxStart: begin
              enabled_q[i]       <= 1'b1;
              cursor_block_q[i]  <= event_in.block;
              cursor_offset_q[i] <= '0;
              wait_q[i]          <= 1'b0;
              resume_q[i]        <= 1'b0;
              settle_q[i]        <= SettleCycles;
            end
            CtxStop: begin
              enabled_q[i] <= 1'b0;
              wait_q[i]    <= 1'b0;
              resume_q[i]  <= 1'b0;
            end
            CtxUpdated: begin
              wait_q[i] <= 1'b0;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // RING RELEASE
  // Stage one takes the highest lag level of every context that still needs a block, stage two
  // forms the low word of published + 1 - level, and stage three carries into the high word.
  therm_t                      release_therm;
  back_t                       release_back_q;
  logic                        release_any_q;
  block_t                      release_base_q;
  logic                        release_base_valid_q;

  logic signed [ LowWidth+1:0] release_low_sum;
  logic        [ LowWidth-1:0] release_low_q;
  logic signed [          1:0] release_carry_q;
  logic        [HighWidth-1:0] release_base_high_q;
  logic                        release_low_valid_q;

  block_t                      release_block_q;
  logic                        release_valid_q;

  always_comb begin
    release_therm = '0;
    for (int i = 0; i < Total; i++) begin
      release_therm = release_therm | needed_therm[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_any_q        <= 1'b0;
      release_base_valid_q <= 1'b0;
      release_low_valid_q  <= 1'b0;
      release_valid_q      <= 1'b0;
    end else begin
      release_any_q        <= (needed != '0);
      release_base_valid_q <= published_valid_level_q;
      release_low_valid_q  <= release_any_q && release_base_valid_q;
      release_valid_q      <= release_low_valid_q;
    end
  end

  assign release_low_sum = $signed(
      {2'b00, release_base_q[LowWidth-1:0]}
  ) - (LowWidth + 2)'(release_back_q);

  always_ff @(posedge clk_i) begin
    release_back_q <= back_of(release_therm);
    release_base_q <= published_level_q;
    release_low_q <= release_low_sum[LowWidth-1:0];
    release_carry_q <= release_low_sum[LowWidth+1:LowWidth];
    release_base_high_q <= release_base_q[BlockWidth-1:LowWidth];
    release_block_q <= {
      release_base_high_q + {{(HighWidth - 2) {release_carry_q[1]}}, release_carry_q}, release_low_q
    };
  end

  assign release_block_o = release_block_q;
  assign release_valid_o = release_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    DispatchHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o[lane] && !dispatch_ready_i[lane] |=> dispatch_valid_o[lane] && $stable(
        dispatch_o[lane]
    ));

    DoneInFlight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_valid_i[lane] |-> (done_i[lane].ctx < context_t'(CONTEXTS))
        && in_flight_q[lane*CONTEXTS+int'(done_i[lane].ctx)]);

    EventInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_valid_i[lane] |-> event_i[lane].ctx < context_t'(CONTEXTS));

    UpdatedWhileWaiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_valid_i[lane] && event_i[lane].kind == CtxUpdated |-> wait_q[lane*CONTEXTS+int'(event_i[lane].ctx)]);

    GrantOnlyReady :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_all[lane*CONTEXTS+:CONTEXTS] & ~ready[lane*CONTEXTS+:CONTEXTS]) == '0);
  end

  for (genvar i = 0; i < Total; i++) begin : g_ctx_sva
    NoGrantInFlight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_all[i] |-> !in_flight_q[i]);

    WaitOnlyEnabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] |-> enabled_q[i] && !in_flight_q[i]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

`ifdef FORMAL
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_formal
    a_done_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !done_valid_i[lane] || ((done_i[lane].ctx < context_t'(CONTEXTS))
        && in_flight_q[lane*CONTEXTS+int'(done_i[lane].ctx)]));

    a_grant_only_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_all[lane*CONTEXTS+:CONTEXTS] & ~ready[lane*CONTEXTS+:CONTEXTS]) == '0);
  end

  for (genvar i = 0; i < Total; i++) begin : g_ctx_formal
    a_no_grant_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_all[i] || !in_flight_q[i]);

    a_wait_only_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !wait_q[i] || (enabled_q[i] && !in_flight_q[i]));
  end
`endif

endmodule
