// Invariants tying the lane scheduler's context state to the reference state kept from its ports.
module nen_lane_sched_inv
  import nen_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned CONTEXTS = 3,
    parameter type block_t = block_num_t,
    parameter type dispatch_t = pass_dispatch_t,
    parameter block_t START_SPAN = block_t'(256),  // starts land this close to the published block
    parameter block_t WRITER_LAG = block_t'(1024),  // the writer waits for a cursor this far behind
    parameter int unsigned RING_BLOCKS = 16,
    localparam int unsigned Total = LANES * CONTEXTS,
    localparam int unsigned LevelWidth = $clog2(RING_BLOCKS + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input block_t published_prev_i,  // published block of the previous cycle
    input block_t [2:0] sched_published_i,  // published block pipeline, newest first
    input logic [2:0] sched_published_valid_i,
    input dispatch_t [LANES-1:0] dispatch_i,
    input logic [LANES-1:0] dispatch_valid_i,
    input logic [Total-1:0] sched_enabled_i,
    input logic [Total-1:0] sched_in_flight_i,
    input logic [Total-1:0] sched_wait_i,
    input logic [Total-1:0] sched_resume_i,
    input block_t [Total-1:0] sched_cursor_block_i,
    input block_offset_t [Total-1:0] sched_cursor_offset_i,
    input logic [Total-1:0] sched_settled_i,  // cursor unchanged for two cycles
    input logic [Total-1:0][LevelWidth-1:0] sched_level_i,
    input logic [Total-1:0] model_enabled_i,
    input logic [Total-1:0] model_in_flight_i,
    input logic [Total-1:0] model_wait_i,
    input logic [Total-1:0] model_resume_i,
    input logic [Total-1:0] model_void_i,
    input block_t [Total-1:0] model_cursor_block_i,
    input block_offset_t [Total-1:0] model_cursor_offset_i,
    input block_t [Total-1:0] model_pass_block_i,
    input block_offset_t [Total-1:0] model_pass_offset_i
);

  localparam int unsigned Top = $bits(block_t) - 1;

  // PUBLISHED BLOCK PIPELINE
  // Each stage holds the block of one cycle earlier than the stage before it, once its valid bit
  // has come through.
  block_t published_step_diff;
  block_t published_step_level;
  logic   published_steps;

  assign published_step_diff = sched_published_i[0] - sched_published_i[1];
  assign published_step_level = sched_published_i[1] - sched_published_i[2];
  assign published_steps = (!sched_published_valid_i[1] || published_step_diff <= block_t'(1))
                         && (!sched_published_valid_i[2] || published_step_level <= block_t'(1))
                         && (!sched_published_valid_i[2] || sched_published_valid_i[1])
                         && (!sched_published_valid_i[1] || sched_published_valid_i[0]);

  /* verilator lint_off SYNCASYNCNET */
  InvPublishedSteps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) published_steps);
  /* verilator lint_on SYNCASYNCNET */

  logic [LANES-1:0] offer_legal;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign offer_legal[lane] = !dispatch_valid_i[lane] || (dispatch_i[lane].ctx < context_t'(CONTEXTS));
  end

  for (genvar i = 0; i < Total; i++) begin : g_ctx
    localparam int unsigned Lane = i / CONTEXTS;
    localparam int unsigned Slot = i % CONTEXTS;

    logic held;
    logic needed;
    logic same_state;
    logic in_flight_split;
    logic resume_split;
    logic wait_idle;
    logic pass_at_cursor;
    logic stopped_void;
    block_t level_lag;
    logic [LevelWidth-1:0] level_expected;
    logic level_settled;
    block_t lead;
    block_t offer_lag;
    logic within_span;
    logic pass_published;
    logic offer_published;

    // An offer in the output register is in flight for the scheduler, and for the reference state
    // only once the lane takes it.
    assign held = dispatch_valid_i[Lane] && (dispatch_i[Lane].ctx == context_t'(Slot));
    assign needed = model_enabled_i[i] || model_in_flight_i[i];

    // SCHEDULER AGAINST REFERENCE
    assign same_state = sched_enabled_i[i] == model_enabled_i[i] && sched_wait_i[i] == model_wait_i[i]
                      && sched_cursor_block_i[i] == model_cursor_block_i[i]
                      && sched_cursor_offset_i[i] == model_cursor_offset_i[i];
    assign in_flight_split = sched_in_flight_i[i] == (model_in_flight_i[i] || held)
                           && !(model_in_flight_i[i] && held);
    assign resume_split = (held ? !sched_resume_i[i] : sched_resume_i[i] == model_resume_i[i])
                        && (!model_resume_i[i] || model_enabled_i[i]);

    // REFERENCE STATE
    // A pass that reads samples starts at the cursor, and a context stopped under a pass makes it
    // void.
    assign wait_idle = !model_wait_i[i] || (model_enabled_i[i] && !model_in_flight_i[i] && !held);
    assign pass_at_cursor = !model_in_flight_i[i] || model_void_i[i]
                          || (model_pass_block_i[i] == model_cursor_block_i[i]
                          && model_pass_offset_i[i] == model_cursor_offset_i[i]);
    assign stopped_void = (!model_in_flight_i[i] || model_enabled_i[i] || model_void_i[i])
                        && (!model_void_i[i] || model_in_flight_i[i]);

    // LAG LEVEL
    // Two cycles after the cursor last changed, the level of a context in use matches the cursor
    // and the oldest stage of the published block.
    assign level_lag = sched_published_i[2] - sched_cursor_block_i[i];

    always_comb begin
      if (!sched_published_valid_i[2] || level_lag[Top]) begin
        level_expected = '0;
      end else if (level_lag < block_t'(RING_BLOCKS)) begin
        level_expected = LevelWidth'(level_lag) + LevelWidth'(1);
      end else begin
        level_expected = LevelWidth'(RING_BLOCKS + 1);
      end
    end

    assign level_settled = !sched_settled_i[i] || !(needed || held) || sched_level_i[i] == level_expected;

    // DISTANCE TO THE WRITER
    // Cursors stay from START_SPAN ahead of the published block to WRITER_LAG behind it, and a
    // pass or an offer that reads samples is at a published block.
    assign lead = published_prev_i - model_cursor_block_i[i] + START_SPAN;
    assign offer_lag = published_prev_i - dispatch_i[Lane].block;
    assign within_span = !(needed || held) || lead <= WRITER_LAG + START_SPAN;
    assign pass_published = !model_in_flight_i[i] || model_void_i[i] || lead >= START_SPAN;
    assign offer_published = !held || offer_lag <= WRITER_LAG;

    // Each invariant is one expression, which the proof and simulation both read.
    /* verilator lint_off SYNCASYNCNET */
    InvSameState :
    assert property (@(posedge clk_i) disable iff (!rst_ni) same_state);

    InvInFlight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_split);

    InvResume :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resume_split);

    InvWaitIdle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_idle);

    InvPassAtCursor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_at_cursor);

    InvStoppedVoid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_void);

    InvLevelSettled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) level_settled);

    InvWithinSpan :
    assert property (@(posedge clk_i) disable iff (!rst_ni) within_span);

    InvPassPublished :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_published);

    InvOfferPublished :
    assert property (@(posedge clk_i) disable iff (!rst_ni) offer_published);
    /* verilator lint_on SYNCASYNCNET */
  end

  /* verilator lint_off SYNCASYNCNET */
  InvOfferLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_legal == '1);
  /* verilator lint_on SYNCASYNCNET */

endmodule
