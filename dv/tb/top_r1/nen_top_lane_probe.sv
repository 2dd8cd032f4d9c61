// Records dumps, loop updates, dispatches and pass ends at the ports of one lane.
package nen_top_probe_pkg;

  typedef enum int {
    ProbeDump,
    ProbeUpdate,
    ProbeDispatch,
    ProbeDone
  } probe_kind_e;

  typedef struct {
    realtime     time_ps;
    probe_kind_e kind;
    int          lane;
    int          ctx;
    longint      index;   // dump index, or the block and offset of a dispatch or pass end
    bit          flag;    // resume of a dispatch, wait_update of a pass end
  } probe_event_t;

  probe_event_t events[$];
  bit enabled;

endpackage

module nen_top_lane_probe
  import nen_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           dispatch_valid_i,
    input logic           dispatch_ready_o,
    input pass_dispatch_t dispatch_i,
    input logic           done_valid_o,
    input pass_done_t     done_o,
    input logic           dump_valid_o,
    input logic           dump_ready_i,
    input dump_t          dump_o,
    input logic           update_valid_i,
    input loop_update_t   update_i
);

  timeunit 1ps; timeprecision 1fs;

  import nen_top_probe_pkg::*;

  logic dump_held;

  function automatic void note(probe_kind_e kind, int ctx, longint index, bit flag);
    probe_event_t e;
    e.time_ps = $realtime;
    e.kind = kind;
    e.lane = int'(LANE);
    e.ctx = ctx;
    e.index = index;
    e.flag = flag;
    events.push_back(e);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      if (dump_valid_o && !dump_held)
        note(ProbeDump, int'(dump_o.channel) % 12, longint'(dump_o.index), 1'b0);
      if (update_valid_i) note(ProbeUpdate, int'(update_i.channel) % 12, 0, 1'b0);
      if (dispatch_valid_i && dispatch_ready_o)
        note(ProbeDispatch, int'(dispatch_i.ctx), longint'({dispatch_i.block, dispatch_i.offset}),
             dispatch_i.resume);
      if (done_valid_o)
        note(ProbeDone, int'(done_o.ctx), longint'({done_o.block, done_o.offset}),
             done_o.wait_update);
    end
    dump_held <= dump_valid_o && !dump_ready_i;
  end

endmodule
