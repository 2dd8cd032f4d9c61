// One RF band: front end, sample ring, its correlator lanes and their scheduler.
module nen_band
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned BAND = 0,
    parameter type ring_req_t = nen_pkg::ring_rd_req_t,
    parameter type ring_rsp_t = nen_pkg::ring_rd_rsp_t,
    parameter type code_ram_req_t = nen_pkg::code_ram_req_t,
    parameter type code_ram_rsp_t = nen_pkg::code_ram_rsp_t,
    localparam int unsigned Lanes = CFG.lanes_per_band
) (
    // sample domain
    input logic                              sample_clk_i,
    input logic                              sample_rst_ni,
    input logic                              rf_valid_i,
    input logic signed [SampleRailWidth-1:0] rf_i_i,
    input logic signed [SampleRailWidth-1:0] rf_q_i,

    // core domain
    input logic clk_i,
    input logic rst_ni,

    // front end and ring
    input  fe_cfg_t      fe_cfg_i,
    input  logic         fe_commit_i,
    input  logic         fe_clear_i,
    output fe_status_t   fe_status_o,
    output smem_status_t smem_status_o,
    output logic         published_valid_o,
    output block_num_t   published_block_o,
    output logic         overrun_o,
    output logic         time_lost_o,
    output logic         fe_valid_o,
    output fe_sample_t   fe_sample_o,

    // acquisition port of the ring
    input  ring_req_t  acq_req_i,
    output ring_rsp_t  acq_rsp_o,
    input  logic       hold_valid_i,
    input  block_num_t hold_block_i,

    // lanes
    input  logic          [Lanes-1:0] cmd_valid_i,
    output logic          [Lanes-1:0] cmd_ready_o,
    input  nco_cmd_t      [Lanes-1:0] cmd_i,
    output logic          [Lanes-1:0] status_valid_o,
    input  logic          [Lanes-1:0] status_ready_i,
    output cmd_status_t   [Lanes-1:0] status_o,
    input  logic          [Lanes-1:0] update_valid_i,
    input  loop_update_t              update_i,
    input  logic          [Lanes-1:0] commit_valid_i,
    output logic          [Lanes-1:0] commit_ready_o,
    input  chan_commit_t              commit_i,
    input  logic          [Lanes-1:0] epoch_valid_i,
    output logic          [Lanes-1:0] epoch_ready_o,
    input  lane_epoch_t   [Lanes-1:0] epoch_i,
    output logic          [Lanes-1:0] latch_valid_o,
    input  logic          [Lanes-1:0] latch_ready_i,
    output epoch_latch_t  [Lanes-1:0] latch_o,
    output logic          [Lanes-1:0] dump_valid_o,
    input  logic          [Lanes-1:0] dump_ready_i,
    output dump_t         [Lanes-1:0] dump_o,
    output logic          [Lanes-1:0] code_ram_req_valid_o,
    input  logic          [Lanes-1:0] code_ram_req_ready_i,
    output code_ram_req_t [Lanes-1:0] code_ram_req_o,
    input  code_ram_rsp_t [Lanes-1:0] code_ram_rsp_i
);

  localparam int unsigned Readers = Lanes + 1;

  // ==========================================================================
  // FRONT END
  // ==========================================================================
  logic       fe_valid;
  fe_sample_t fe_sample;
  band_gen_t  band_gen;
  logic       ring_flush;
  logic       time_lost;

  nen_fe #(
      .CFG(CFG)
  ) u_fe (
      .sample_clk_i         (sample_clk_i),
      .sample_rst_ni        (sample_rst_ni),
      .rf_valid_i           (rf_valid_i),
      .rf_i_i               (rf_i_i),
      .rf_q_i               (rf_q_i),
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (fe_cfg_i),
      .cfg_commit_i         (fe_commit_i),
      .discontinuity_clear_i(fe_clear_i),
      .out_valid_o          (fe_valid),
      .out_o                (fe_sample),
      .band_gen_o           (band_gen),
      .ring_flush_o         (ring_flush),
      .time_lost_o          (time_lost),
      .status_o             (fe_status_o)
  );

  assign time_lost_o = time_lost;
  assign fe_valid_o  = fe_valid;
  assign fe_sample_o = fe_sample;

  // ==========================================================================
  // SAMPLE RING
  // ==========================================================================
  ring_req_t  ring_req        [Readers];
  ring_rsp_t  ring_rsp        [Readers];
  logic       published_valid;
  block_num_t published_block;
  logic       release_valid;
  block_num_t release_block;

  nen_smem #(
      .CFG     (CFG),
      .rd_req_t(ring_req_t),
      .rd_rsp_t(ring_rsp_t)
  ) u_smem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fe_valid_i       (fe_valid),
      .fe_i             (fe_sample),
      .band_gen_i       (band_gen),
      .flush_i          (ring_flush),
      .rd_req_i         (ring_req),
      .rd_rsp_o         (ring_rsp),
      .published_valid_o(published_valid),
      .published_block_o(published_block),
      .release_valid_i  (release_valid),
      .release_block_i  (release_block),
      .hold_valid_i     (hold_valid_i),
      .hold_block_i     (hold_block_i),
      .overrun_o        (overrun_o),
      .status_o         (smem_status_o)
  );

  assign ring_req[Lanes] = acq_req_i;
  assign acq_rsp_o = ring_rsp[Lanes];
  assign published_valid_o = published_valid;
  assign published_block_o = published_block;

  // ==========================================================================
  // SCHEDULER
  // ==========================================================================
  logic           [Lanes-1:0] dispatch_valid;
  logic           [Lanes-1:0] dispatch_ready;
  pass_dispatch_t [Lanes-1:0] dispatch;
  logic           [Lanes-1:0] done_valid;
  pass_done_t     [Lanes-1:0] done;
  logic           [Lanes-1:0] event_valid;
  ctx_event_t     [Lanes-1:0] ctx_event;

  nen_lane_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .published_block_i(published_block),
      .published_valid_i(published_valid),
      .release_block_o  (release_block),
      .release_valid_o  (release_valid),
      .dispatch_o       (dispatch),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_ready_i (dispatch_ready),
      .done_i           (done),
      .done_valid_i     (done_valid),
      .event_i          (ctx_event),
      .event_valid_i    (event_valid)
  );


  // ==========================================================================
  // LANES
  // ==========================================================================
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    nen_lane #(
        .CFG           (CFG),
        .LANE          (BAND * Lanes + l),
        .ring_req_t    (ring_req_t),
        .ring_rsp_t    (ring_rsp_t),
        .code_ram_req_t(code_ram_req_t),
        .code_ram_rsp_t(code_ram_rsp_t)
    ) u_lane (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .dispatch_valid_i    (dispatch_valid[l]),
        .dispatch_ready_o    (dispatch_ready[l]),
        .dispatch_i          (dispatch[l]),
        .done_valid_o        (done_valid[l]),
        .done_o              (done[l]),
        .event_valid_o       (event_valid[l]),
        .event_o             (ctx_event[l]),
        .ring_req_o          (ring_req[l]),
        .ring_rsp_i          (ring_rsp[l]),
        .cmd_valid_i         (cmd_valid_i[l]),
        .cmd_ready_o         (cmd_ready_o[l]),
        .cmd_i               (cmd_i[l]),
        .status_valid_o      (status_valid_o[l]),
        .status_ready_i      (status_ready_i[l]),
        .status_o            (status_o[l]),
        .update_valid_i      (update_valid_i[l]),
        .update_i            (update_i),
        .commit_valid_i      (commit_valid_i[l]),
        .commit_ready_o      (commit_ready_o[l]),
        .commit_i            (commit_i),
        .epoch_valid_i       (epoch_valid_i[l]),
        .epoch_ready_o       (epoch_ready_o[l]),
        .epoch_i             (epoch_i[l]),
        .latch_valid_o       (latch_valid_o[l]),
        .latch_ready_i       (latch_ready_i[l]),
        .latch_o             (latch_o[l]),
        .dump_valid_o        (dump_valid_o[l]),
        .dump_ready_i        (dump_ready_i[l]),
        .dump_o              (dump_o[l]),
        .time_lost_i         (time_lost),
        .code_ram_req_valid_o(code_ram_req_valid_o[l]),
        .code_ram_req_ready_i(code_ram_req_ready_i[l]),
        .code_ram_req_o      (code_ram_req_o[l]),
        .code_ram_rsp_i      (code_ram_rsp_i[l])
    );
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // handshakes between the scheduler, the command queue and the lanes
  for (genvar l = 0; l < Lanes; l++) begin : g_sva
    DispatchHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid[l] && !dispatch_ready[l] |=> dispatch_valid[l] && $stable(
        dispatch[l]
    ));

    CommandHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid_i[l] && !cmd_ready_o[l] |=> cmd_valid_i[l] && $stable(
        cmd_i[l]
    ));
  end

  FlushNotWithSample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_flush |-> !fe_valid);
`endif

endmodule
