// Proof harness of the lane scheduler with free lane and ring inputs.
package nen_lane_sched_proof_pkg;
  import nen_pkg::*;

  // Block numbers are narrowed for the proof. The split of the cursor subtract is kept, with a
  // high part of four bits, so the borrow across it and the wrap of the block number are reached.
  localparam int unsigned ProofBlockWidth = 12;
  localparam int unsigned ProofLowWidth = 8;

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

  // The trace starts with one cycle of reset. A reset in mid-traffic clears the scheduler and the
  // reference state alike, and is left to simulation.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // The published block moves by one at most, also while it is not valid, and starts land within
  // 256 blocks of it, far inside the serial window of 2048 blocks.
  proof_block_t published_prev_q;

  always_ff @(posedge clk_i) published_prev_q <= published_block_i;

  a_published_step :
  assume property (@(posedge clk_i)
      !started_q || (published_block_i - published_prev_q) <= proof_block_t'(1));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_span
    proof_block_t distance;

    assign distance = event_i[lane].block - published_block_i + proof_block_t'(256);

    a_start_span :
    assume property (@(posedge clk_i)
        !event_valid_i[lane] || event_i[lane].kind != CtxStart || distance < proof_block_t'(512));
  end

  // The writer waits while a context that still needs blocks lags by 1024 blocks or more. With the
  // shipped 55-bit block numbers no context gets near the serial window, and the proof keeps the
  // same distance to it.
  logic [LANES*CONTEXTS-1:0] near_writer;

  for (genvar i = 0; i < LANES * CONTEXTS; i++) begin : g_near
    proof_block_t lag;

    assign lag = published_prev_q - u_props.cursor_block_m[i];
    assign near_writer[i] = !u_props.needed_m[i] || lag < proof_block_t'(1024)
                          || lag >= proof_block_t'(3072);
  end

  a_writer_waits :
  assume property (@(posedge clk_i)
      !started_q || published_block_i == published_prev_q || near_writer == '1);

  proof_block_t release_block;
  logic release_valid;
  proof_dispatch_t [LANES-1:0] dispatch;
  logic [LANES-1:0] dispatch_valid;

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
