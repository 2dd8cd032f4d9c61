// Proof harness of the lane scheduler with free lane and ring inputs.
`ifndef PROOF_BLOCK_WIDTH
`define PROOF_BLOCK_WIDTH 12
`endif

package nen_lane_sched_proof_pkg;
  import nen_pkg::*;

  // Block numbers are narrowed for the proof, to 12 bits unless a task sets PROOF_BLOCK_WIDTH. The
  // split of the cursor subtract is kept, with a high part of four bits, so the borrow across it and
  // the wrap of the block number are reached. The low part must hold the ring size of 16, so the
  // narrowest width is 9.
  localparam int unsigned ProofBlockWidth = `PROOF_BLOCK_WIDTH;
  localparam int unsigned ProofLowWidth = ProofBlockWidth - 4;

  typedef logic [ProofBlockWidth-1:0] proof_block_t;

  typedef struct packed {
    context_t      ctx;
    proof_block_t  block;
    block_offset_t offset;
    logic          resume;
  } proof_dispatch_t;

  typedef struct packed {
    context_t      ctx;
    proof_block_t  block;
    block_offset_t offset;
    logic          wait_update;
    logic          stopped;
  } proof_done_t;

  typedef struct packed {
    context_t        ctx;
    ctx_event_kind_e kind;
    proof_block_t    block;
  } proof_event_t;
endpackage

module nen_lane_sched_formal
  import nen_pkg::*;
  import nen_lane_sched_proof_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned CONTEXTS = 3
) (
    input logic                     clk_i,
    input proof_block_t             published_block_i,
    input logic                     published_valid_i,
    input logic         [LANES-1:0] dispatch_ready_i,
    input proof_done_t  [LANES-1:0] done_i,
    input logic         [LANES-1:0] done_valid_i,
    input proof_event_t [LANES-1:0] event_i,
    input logic         [LANES-1:0] event_valid_i
);

  if (ProofLowWidth <= $clog2(NEN_CFG_DEFAULT.ring_blocks)) begin : g_width_check
    $error("PROOF_BLOCK_WIDTH leaves the low part of the cursor subtract narrower than the ring");
  end

  // The trace starts with one cycle of reset. A reset in mid-traffic clears the scheduler and the
  // reference state alike, and is left to simulation.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // The published block moves by one at most, also while it is not valid, and starts land within
  // a sixteenth of the block number range of it (256 blocks at 12 bits), far inside the serial
  // window of half the range.
  localparam proof_block_t StartSpan = proof_block_t'(1) << (ProofBlockWidth - 4);
  localparam proof_block_t WriterLag = proof_block_t'(1) << (ProofBlockWidth - 2);

  proof_block_t published_prev_q;

  always_ff @(posedge clk_i) published_prev_q <= published_block_i;

  a_published_step :
  assume property (@(posedge clk_i)
      !started_q || (published_block_i - published_prev_q) <= proof_block_t'(1));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_span
    proof_block_t distance;

    assign distance = event_i[lane].block - published_block_i + StartSpan;

    a_start_span :
    assume property (@(posedge clk_i)
        !event_valid_i[lane] || event_i[lane].kind != CtxStart || distance < 2 * StartSpan);
  end

  proof_block_t release_block;
  logic release_valid;
  proof_dispatch_t [LANES-1:0] dispatch;
  logic [LANES-1:0] dispatch_valid;

  // The writer waits while a context that still needs blocks, or has an offer waiting in its lane's
  // output register, or the block of that offer, lags by a quarter of the range or more (1024
  // blocks at 12 bits). With the
  // shipped 55-bit block numbers no context gets near the serial window, and the proof keeps the
  // same distance to it. The offers count because a lane may hold one for as long as it likes, and
  // the proof without a bound would otherwise let the writer wrap past it.
  logic [LANES*CONTEXTS-1:0] offer_held;
  logic [LANES*CONTEXTS-1:0] near_writer;

  for (genvar i = 0; i < LANES * CONTEXTS; i++) begin : g_near
    localparam int unsigned Lane = i / CONTEXTS;
    localparam int unsigned Slot = i % CONTEXTS;

    proof_block_t lag;
    proof_block_t offer_lag;

    assign offer_held[i] = dispatch_valid[Lane] && (dispatch[Lane].ctx == context_t'(Slot));
    assign lag = published_prev_q - u_props.cursor_block_m[i];
    assign offer_lag = published_prev_q - dispatch[Lane].block;
    assign near_writer[i] = (!(u_props.needed_m[i] || offer_held[i]) || lag < WriterLag
                          || lag >= 3 * WriterLag) && (!offer_held[i] || offer_lag < WriterLag);
  end

  a_writer_waits :
  assume property (@(posedge clk_i)
      !started_q || published_block_i == published_prev_q || near_writer == '1);

  nen_lane_sched #(
      .LANES     (LANES),
      .CONTEXTS  (CONTEXTS),
      .block_t   (proof_block_t),
      .dispatch_t(proof_dispatch_t),
      .done_t    (proof_done_t),
      .event_t   (proof_event_t),
      .LOW_WIDTH (ProofLowWidth)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .published_block_i(published_block_i),
      .published_valid_i(published_valid_i),
      .release_block_o  (release_block),
      .release_valid_o  (release_valid),
      .dispatch_o       (dispatch),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_ready_i (dispatch_ready_i),
      .done_i           (done_i),
      .done_valid_i     (done_valid_i),
      .event_i          (event_i),
      .event_valid_i    (event_valid_i)
  );

  nen_lane_sched_props #(
      .LANES     (LANES),
      .CONTEXTS  (CONTEXTS),
      .block_t   (proof_block_t),
      .dispatch_t(proof_dispatch_t),
      .done_t    (proof_done_t),
      .event_t   (proof_event_t)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .published_block_i(published_block_i),
      .published_valid_i(published_valid_i),
      .release_block_o  (release_block),
      .release_valid_o  (release_valid),
      .dispatch_o       (dispatch),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_ready_i (dispatch_ready_i),
      .done_i           (done_i),
      .done_valid_i     (done_valid_i),
      .event_i          (event_i),
      .event_valid_i    (event_valid_i)
  );

  // INVARIANTS
  // Together with the properties they are inductive, which the unbounded tasks use.
  logic          [LANES*CONTEXTS-1:0]      sched_enabled;
  logic          [LANES*CONTEXTS-1:0]      sched_in_flight;
  logic          [LANES*CONTEXTS-1:0]      sched_wait;
  logic          [LANES*CONTEXTS-1:0]      sched_resume;
  proof_block_t  [               2:0]      sched_published;
  logic          [               2:0]      sched_published_valid;
  logic          [LANES*CONTEXTS-1:0]      sched_settled;
  logic          [LANES*CONTEXTS-1:0][4:0] sched_level;
  proof_block_t  [LANES*CONTEXTS-1:0]      sched_cursor_block;
  block_offset_t [LANES*CONTEXTS-1:0]      sched_cursor_offset;
  proof_block_t  [LANES*CONTEXTS-1:0]      model_cursor_block;
  block_offset_t [LANES*CONTEXTS-1:0]      model_cursor_offset;
  proof_block_t  [LANES*CONTEXTS-1:0]      model_pass_block;
  block_offset_t [LANES*CONTEXTS-1:0]      model_pass_offset;

  assign sched_enabled = u_dut.enabled_q;
  assign sched_in_flight = u_dut.in_flight_q;
  assign sched_wait = u_dut.wait_q;
  assign sched_resume = u_dut.resume_q;
  assign sched_published = {u_dut.published_level_q, u_dut.published_diff_q, u_dut.published_q};
  assign sched_published_valid = {
    u_dut.published_valid_level_q, u_dut.published_valid_diff_q, u_dut.published_valid_q
  };

  for (genvar i = 0; i < LANES * CONTEXTS; i++) begin : g_state
    assign sched_cursor_block[i]  = u_dut.cursor_block_q[i];
    assign sched_cursor_offset[i] = u_dut.cursor_offset_q[i];
    assign sched_settled[i]       = u_dut.settle_q[i] == '0;
    assign sched_level[i]         = u_dut.level_q[i];
    assign model_cursor_block[i]  = u_props.cursor_block_m[i];
    assign model_cursor_offset[i] = u_props.cursor_offset_m[i];
    assign model_pass_block[i]    = u_props.pass_block_m[i];
    assign model_pass_offset[i]   = u_props.pass_offset_m[i];
  end

  nen_lane_sched_inv #(
      .LANES     (LANES),
      .CONTEXTS  (CONTEXTS),
      .block_t   (proof_block_t),
      .dispatch_t(proof_dispatch_t),
      .START_SPAN(StartSpan),
      .WRITER_LAG(WriterLag)
  ) u_inv (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .published_prev_i       (published_prev_q),
      .sched_published_i      (sched_published),
      .sched_published_valid_i(sched_published_valid),
      .dispatch_i             (dispatch),
      .dispatch_valid_i       (dispatch_valid),
      .sched_enabled_i        (sched_enabled),
      .sched_in_flight_i      (sched_in_flight),
      .sched_wait_i           (sched_wait),
      .sched_resume_i         (sched_resume),
      .sched_cursor_block_i   (sched_cursor_block),
      .sched_cursor_offset_i  (sched_cursor_offset),
      .sched_settled_i        (sched_settled),
      .sched_level_i          (sched_level),
      .model_enabled_i        (u_props.enabled_m),
      .model_in_flight_i      (u_props.in_flight_m),
      .model_wait_i           (u_props.wait_m),
      .model_resume_i         (u_props.resume_m),
      .model_void_i           (u_props.void_m),
      .model_cursor_block_i   (model_cursor_block),
      .model_cursor_offset_i  (model_cursor_offset),
      .model_pass_block_i     (model_pass_block),
      .model_pass_offset_i    (model_pass_offset)
  );

  // REACHABILITY
  logic [1:0] accepted_count_q = '0;

  always_ff @(posedge clk_i) begin
    if (dispatch_valid[0] && dispatch_ready_i[0] && dispatch[0].ctx == '0 && accepted_count_q != '1) begin
      accepted_count_q <= accepted_count_q + 1'b1;
    end
  end

  c_second_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accepted_count_q == 2'd2);

  c_resumed_offer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid[0] && dispatch[0].resume);

  c_release_checked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_props.g_ctx[0].aged && u_props.needed_m[0] && release_valid);

  c_wait_at_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_props.g_ctx[0].others_m == 5'(u_props.WAIT_BOUND));

endmodule
