// Epoch accounting of a lane: every context gets a latch or an absent entry at every epoch.
module nen_chctx_epoch
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANE = 0,
    localparam int unsigned Contexts = CFG.contexts_per_lane
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         live_i,
    input  logic                         epoch_valid_i,
    output logic                         epoch_ready_o,
    input  lane_epoch_t                  epoch_i,
    // accounting, a grant of the context RAM arbiter
    output logic                         account_req_o,
    input  logic                         account_grant_i,
    input  logic          [Contexts-1:0] enabled_i,
    input  logic          [Contexts-1:0] lost_i,
    input  logic          [Contexts-1:0] ran_i,
    input  sample_index_t [Contexts-1:0] cursor_i,
    // open epoch
    output logic                         open_o,
    output lane_epoch_t                  epoch_o,
    output logic          [Contexts-1:0] pending_o,
    // a context's latch was taken, or it stopped before its latch
    input  logic                         latched_i,
    input  context_t                     latched_ctx_i,
    input  logic                         stopped_i,
    input  context_t                     stopped_ctx_i,
    input  latch_kind_e                  stopped_kind_i,
    // absent entries
    output logic                         absent_valid_o,
    input  logic                         absent_ready_i,
    output epoch_latch_t                 absent_o
);

  localparam int unsigned FirstChannel = LANE * Contexts;

  logic                       new_q;  // taken, not yet accounted
  logic                       open_q;
  lane_epoch_t                epoch_q;
  logic        [Contexts-1:0] pending_q;
  logic        [Contexts-1:0] absent_q;
  latch_kind_e [Contexts-1:0] kind_q;
  context_t                   absent_ctx;

  assign epoch_ready_o = live_i && !new_q && !open_q;
  assign account_req_o = new_q;
  assign open_o = open_q;
  assign epoch_o = epoch_q;
  assign pending_o = pending_q;

  always_comb begin
    absent_ctx = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (absent_q[c]) begin
        absent_ctx = context_t'(c);
      end
    end
  end

  assign absent_valid_o = (absent_q != '0);

  always_comb begin
    absent_o = '0;
    absent_o.channel = channel_t'(FirstChannel) + channel_t'(absent_ctx);
    absent_o.kind = kind_q[absent_ctx];
    absent_o.epoch = epoch_q.number;
    absent_o.index = epoch_q.index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q <= 1'b0;
      open_q <= 1'b0;
      epoch_q <= '0;
      pending_q <= '0;
      absent_q <= '0;
      kind_q <= {Contexts{LatchDisabled}};
    end else begin
      if (epoch_valid_i && epoch_ready_o) begin
        new_q   <= 1'b1;
        epoch_q <= epoch_i;
      end

      if (absent_valid_o && absent_ready_i) begin
        absent_q[absent_ctx] <= 1'b0;
      end

      if (latched_i) begin
        pending_q[latched_ctx_i] <= 1'b0;
      end

      if (stopped_i && pending_q[stopped_ctx_i]) begin
        pending_q[stopped_ctx_i] <= 1'b0;
        absent_q[stopped_ctx_i] <= 1'b1;
        kind_q[stopped_ctx_i] <= stopped_kind_i;
      end

      // ACCOUNTING
      // The cursor of a context is the next sample whose latch it has not taken.
      if (account_grant_i) begin
        new_q  <= 1'b0;
        open_q <= 1'b1;
        for (int c = 0; c < Contexts; c++) begin
          if (!enabled_i[c]) begin
            absent_q[c] <= 1'b1;
            kind_q[c]   <= lost_i[c] ? LatchStopped : LatchDisabled;
          end else if (epoch_q.index < cursor_i[c]) begin
            absent_q[c] <= 1'b1;
            kind_q[c]   <= ran_i[c] ? LatchStopped : LatchNotStarted;
          end else begin
            pending_q[c] <= 1'b1;
          end
        end
      end else if (open_q && pending_q == '0 && absent_q == '0) begin
        open_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  EpochHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_valid_i && !epoch_ready_o |=> epoch_valid_i && $stable(
      epoch_i
  ));

  AccountedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & absent_q) == '0);

  NoRetireWhileNew :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      account_grant_i |-> pending_q == '0 && absent_q == '0);

  NoAccountingClash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      account_grant_i |-> !latched_i && !stopped_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
