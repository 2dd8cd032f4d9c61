// Ports and instance of one correlator lane, included in a testbench module that declares clk and
// rst_n and sets CFG and Lane.

  logic           dispatch_valid;
  logic           dispatch_ready;
  pass_dispatch_t dispatch;
  logic           done_valid;
  pass_done_t     done;
  logic           event_valid;
  ctx_event_t     ctx_event;
  ring_rd_req_t   ring_req;
  ring_rd_rsp_t   ring_rsp;
  logic           cmd_valid;
  logic           cmd_ready;
  nco_cmd_t       cmd;
  logic           status_valid;
  logic           status_ready;
  cmd_status_t    status;
  logic           update_valid;
  loop_update_t   update;
  logic           commit_valid;
  logic           commit_ready;
  chan_commit_t   commit;
  logic           epoch_valid;
  logic           epoch_ready;
  lane_epoch_t    epoch;
  logic           latch_valid;
  logic           latch_ready;
  epoch_latch_t   latch;
  logic           dump_valid;
  logic           dump_ready;
  dump_t          dump;
  logic           time_lost;
  logic           code_ram_req_valid;
  logic           code_ram_req_ready;
  code_ram_req_t  code_ram_req;
  code_ram_rsp_t  code_ram_rsp;

  nen_lane #(
      .CFG (CFG),
      .LANE(Lane)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_ready_o    (dispatch_ready),
      .dispatch_i          (dispatch),
      .done_valid_o        (done_valid),
      .done_o              (done),
      .event_valid_o       (event_valid),
      .event_o             (ctx_event),
      .ring_req_o          (ring_req),
      .ring_rsp_i          (ring_rsp),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .status_valid_o      (status_valid),
      .status_ready_i      (status_ready),
      .status_o            (status),
      .update_valid_i      (update_valid),
      .update_i            (update),
      .commit_valid_i      (commit_valid),
      .commit_ready_o      (commit_ready),
      .commit_i            (commit),
      .epoch_valid_i       (epoch_valid),
      .epoch_ready_o       (epoch_ready),
      .epoch_i             (epoch),
      .latch_valid_o       (latch_valid),
      .latch_ready_i       (latch_ready),
      .latch_o             (latch),
      .dump_valid_o        (dump_valid),
      .dump_ready_i        (dump_ready),
      .dump_o              (dump),
      .time_lost_i         (time_lost),
      .code_ram_req_valid_o(code_ram_req_valid),
      .code_ram_req_ready_i(code_ram_req_ready),
      .code_ram_req_o      (code_ram_req),
      .code_ram_rsp_i      (code_ram_rsp)
  );
