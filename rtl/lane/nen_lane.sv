// One correlator lane: context RAM and control, chip generator, datapath and output FIFOs.
module nen_lane
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANE = 0,
    parameter type ring_req_t = ring_rd_req_t,
    parameter type ring_rsp_t = ring_rd_rsp_t,
    parameter type code_ram_req_t = nen_pkg::code_ram_req_t,
    parameter type code_ram_rsp_t = nen_pkg::code_ram_rsp_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           dispatch_valid_i,
    output logic           dispatch_ready_o,
    input  pass_dispatch_t dispatch_i,
    output logic           done_valid_o,
    output pass_done_t     done_o,
    output logic           event_valid_o,
    output ctx_event_t     event_o,
    output ring_req_t      ring_req_o,
    input  ring_rsp_t      ring_rsp_i,
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  nco_cmd_t       cmd_i,
    output logic           status_valid_o,
    input  logic           status_ready_i,
    output cmd_status_t    status_o,
    input  logic           update_valid_i,
    input  loop_update_t   update_i,
    input  logic           commit_valid_i,
    output logic           commit_ready_o,
    input  chan_commit_t   commit_i,
    input  logic           epoch_valid_i,
    output logic           epoch_ready_o,
    input  lane_epoch_t    epoch_i,
    output logic           latch_valid_o,
    input  logic           latch_ready_i,
    output epoch_latch_t   latch_o,
    output logic           dump_valid_o,
    input  logic           dump_ready_i,
    output dump_t          dump_o,
    input  logic           time_lost_i,
    output logic           code_ram_req_valid_o,
    input  logic           code_ram_req_ready_i,
    output code_ram_req_t  code_ram_req_o,
    input  code_ram_rsp_t  code_ram_rsp_i
);

  // CONTEXT CONTROL
  logic           pass_valid;
  logic           pass_ready;
  lane_pass_t     pass;
  logic           final_valid;
  logic           final_ready;
  lane_final_t    final_state;
  logic           fill_valid;
  logic           fill_ready;
  code_fill_req_t fill;
  logic           chips_valid;
  logic           chips_ready;
  code_fill_rsp_t chips;
  logic           absent_valid;
  logic           absent_ready;
  epoch_latch_t   absent;
  logic           stop_valid;
  context_t       stop_ctx;

  nen_chctx #(
      .CFG (CFG),
      .LANE(LANE)
  ) u_chctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_i      (dispatch_i),
      .done_valid_o    (done_valid_o),
      .done_o          (done_o),
      .event_valid_o   (event_valid_o),
      .event_o         (event_o),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .status_valid_o  (status_valid_o),
      .status_ready_i  (status_ready_i),
      .status_o        (status_o),
      .update_valid_i  (update_valid_i),
      .update_i        (update_i),
      .commit_valid_i  (commit_valid_i),
      .commit_ready_o  (commit_ready_o),
      .commit_i        (commit_i),
      .epoch_valid_i   (epoch_valid_i),
      .epoch_ready_o   (epoch_ready_o),
      .epoch_i         (epoch_i),
      .absent_valid_o  (absent_valid),
      .absent_ready_i  (absent_ready),
      .absent_o        (absent),
      .time_lost_i     (time_lost_i),
      .stop_valid_i    (stop_valid),
      .stop_ctx_i      (stop_ctx),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_o          (pass),
      .final_valid_i   (final_valid),
      .final_ready_o   (final_ready),
      .final_i         (final_state),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fill_o          (fill),
      .chips_valid_i   (chips_valid),
      .chips_ready_o   (chips_ready),
      .chips_i         (chips)
  );

  // CHIP GENERATOR
  nen_code #(
      .CFG      (CFG),
      .ram_req_t(code_ram_req_t),
      .ram_rsp_t(code_ram_rsp_t)
  ) u_code (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (fill_valid),
      .req_ready_o    (fill_ready),
      .req_i          (fill),
      .rsp_valid_o    (chips_valid),
      .rsp_ready_i    (chips_ready),
      .rsp_o          (chips),
      .ram_req_valid_o(code_ram_req_valid_o),
      .ram_req_ready_i(code_ram_req_ready_i),
      .ram_req_o      (code_ram_req_o),
      .ram_rsp_i      (code_ram_rsp_i)
  );

  // DATAPATH
  // A full output FIFO holds the whole datapath, so no dump or latch is ever dropped.
  logic         hold;
  logic         dump_push;
  dump_t        dump_entry;
  logic         latch_push;
  epoch_latch_t latch_entry;
  logic         dump_in_ready;
  logic         latch_in_ready;

  assign hold = !dump_in_ready || !latch_in_ready;

  nen_corr #(
      .CFG       (CFG),
      .LANE      (LANE),
      .ring_req_t(ring_req_t),
      .ring_rsp_t(ring_rsp_t)
  ) u_corr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hold_i       (hold),
      .pass_valid_i (pass_valid),
      .pass_ready_o (pass_ready),
      .pass_i       (pass),
      .final_valid_o(final_valid),
      .final_ready_i(final_ready),
      .final_o      (final_state),
      .ring_req_o   (ring_req_o),
      .ring_rsp_i   (ring_rsp_i),
      .dump_push_o  (dump_push),
      .dump_o       (dump_entry),
      .latch_push_o (latch_push),
      .latch_o      (latch_entry),
      .stop_valid_o (stop_valid),
      .stop_ctx_o   (stop_ctx)
  );

  // OUTPUT FIFOS
  // Latches from the datapath go first, absent entries fill the other cycles.
  assign absent_ready = latch_in_ready && !latch_push;

  nen_lane_out #(
      .CFG(CFG)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dump_push_i  (dump_push),
      .dump_room_o  (dump_in_ready),
      .dump_i       (dump_entry),
      .dump_valid_o (dump_valid_o),
      .dump_ready_i (dump_ready_i),
      .dump_o       (dump_o),
      .latch_push_i (latch_push || absent_valid),
      .latch_room_o (latch_in_ready),
      .latch_i      (latch_push ? latch_entry : absent),
      .latch_valid_o(latch_valid_o),
      .latch_ready_i(latch_ready_i),
      .latch_o      (latch_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  DumpNeverLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_push |-> dump_in_ready);

  LatchNeverLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_push |-> latch_in_ready);

  DumpHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(
      dump_o
  ));

  // COVER POINTS
  CoverCommandMidBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o && status_ready_i && status_o.status == CmdApplied &&
      status_o.index[BlockOffsetWidth-1:0] != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
