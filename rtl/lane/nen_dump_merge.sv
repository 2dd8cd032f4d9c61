// Round-robin merge of the lane dump streams, broadcast to the loop, lock and DMA units.
module nen_dump_merge
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANES = CFG.bands * CFG.lanes_per_band,
    parameter type item_t = dump_t
) (
    input logic clk_i,
    input logic rst_ni,

    // lanes
    input  item_t [LANES-1:0] lane_dump_i,
    input  logic  [LANES-1:0] lane_valid_i,
    output logic  [LANES-1:0] lane_ready_o,

    // loop engine
    output item_t loop_dump_o,
    output logic  loop_valid_o,
    input  logic  loop_ready_i,

    // lock unit
    output item_t lock_dump_o,
    output logic  lock_valid_o,
    input  logic  lock_ready_i,

    // record writer, which takes or drops in the cycle offered
    output item_t dma_dump_o,
    output logic  dma_valid_o
);

  localparam int unsigned IndexWidth = (LANES > 1) ? $clog2(LANES) : 1;

  item_t dump_q;
  logic loop_pending_q;
  logic lock_pending_q;
  logic dma_valid_q;
  logic active_q;  // out of reset, so the lanes may hand over

  logic [LANES-1:0] request;
  logic [LANES-1:0] grant;
  logic [IndexWidth-1:0] index;
  logic loop_free;
  logic lock_free;
  logic load;
  item_t selected;

  // ARBITRATION
  // The output register takes a new dump once both held copies leave in this cycle.
  assign loop_free = !loop_pending_q || loop_ready_i;
  assign lock_free = !lock_pending_q || lock_ready_i;
  assign request   = (active_q && loop_free && lock_free) ? lane_valid_i : '0;

  nen_arb_rr #(
      .N(LANES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .grant_o      (grant),
      .grant_index_o(index)
  );

  assign load = (grant != '0);
  assign lane_ready_o = grant;

  assign selected = lane_dump_i[index];

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_pending_q <= 1'b0;
      lock_pending_q <= 1'b0;
      dma_valid_q    <= 1'b0;
      active_q       <= 1'b0;
    end else begin
      active_q       <= 1'b1;
      loop_pending_q <= load || (loop_pending_q && !loop_ready_i);
      lock_pending_q <= load || (lock_pending_q && !lock_ready_i);
      dma_valid_q    <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      dump_q <= selected;
    end
  end

  assign loop_dump_o  = dump_q;
  assign loop_valid_o = loop_pending_q;
  assign lock_dump_o  = dump_q;
  assign lock_valid_o = lock_pending_q;
  assign dma_dump_o   = dump_q;
  assign dma_valid_o  = dma_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  LoopHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_valid_o && !loop_ready_i |=> loop_valid_o && $stable(
      loop_dump_o
  ));

  LockHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_valid_o && !lock_ready_i |=> lock_valid_o && $stable(
      lock_dump_o
  ));

  // The record writer sees each dump once, in the cycle it enters the register.
  DmaOnLoad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |=> dma_valid_o);

  DmaOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load |=> !dma_valid_o);

  NoLoadWhileHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> loop_free && lock_free);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    LaneHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_valid_i[lane] && !lane_ready_o[lane] |=> lane_valid_i[lane] && $stable(
        lane_dump_i[lane]
    ));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
