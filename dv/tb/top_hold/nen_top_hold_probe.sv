package nen_top_hold_pkg;

  typedef enum int {
    HoldCommit,  // commit taken by the lane
    HoldOffer,   // first cycle of an epoch at the lane's port
    HoldTaken,   // epoch taken by the lane
    HoldFree,    // commit register free again
    HoldStart    // CtxStart
  } hold_kind_e;

  typedef struct {
    realtime    time_ps;
    hold_kind_e kind;
    int         lane;
    int         channel;
    int         action;   // commit action
    longint     number;   // epoch number
    longint     index;    // epoch sample, or the start block
  } hold_event_t;

  hold_event_t events[$];
  bit enabled;
  longint record_waits;  // cycles the gatherer's record output waited

endpackage

module nen_top_hold_probe
  import nen_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned CONTEXTS = 12
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         commit_valid_i,
    input logic         commit_ready_o,
    input chan_commit_t commit_i,
    input logic         epoch_valid_i,
    input logic         epoch_ready_o,
    input lane_epoch_t  epoch_i,
    input logic         event_valid_o,
    input ctx_event_t   event_o
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_hold_pkg::*;

  logic offer_waiting;
  logic commit_ready_q;

  function automatic void note(hold_kind_e kind, int channel, int action, longint number,
                               longint index);
    hold_event_t e;
    e.time_ps = $realtime;
    e.kind = kind;
    e.lane = int'(LANE);
    e.channel = channel;
    e.action = action;
    e.number = number;
    e.index = index;
    events.push_back(e);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      if (commit_valid_i && commit_ready_o)
        note(HoldCommit, int'(commit_i.channel), int'(commit_i.action), 0, 0);
      if (epoch_valid_i && !offer_waiting)
        note(HoldOffer, 0, 0, longint'(epoch_i.number), longint'(epoch_i.index));
      if (epoch_valid_i && epoch_ready_o)
        note(HoldTaken, 0, 0, longint'(epoch_i.number), longint'(epoch_i.index));
      if (commit_ready_o && !commit_ready_q) note(HoldFree, 0, 0, 0, 0);
      if (event_valid_o && event_o.kind == CtxStart)
        note(HoldStart, int'(LANE * CONTEXTS) + int'(event_o.ctx), 0, 0, longint'(event_o.block));
    end
    offer_waiting <= rst_ni && epoch_valid_i && !epoch_ready_o;
    commit_ready_q <= rst_ni && commit_ready_o;
  end

endmodule
