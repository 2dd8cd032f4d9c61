// Nenana-GNSS baseband: two bands of lanes, acquisition, loops, lock detection, epochs, time base, DMA and registers.
module nen_top
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    parameter type axi_req_t = nen_pkg::axi_req_t,
    parameter type axi_rsp_t = nen_pkg::axi_rsp_t,
    localparam int unsigned Bands = CFG.bands,
    localparam int unsigned Events = CFG.event_inputs,
    localparam int unsigned IrqLines = 6
) (
    // sample domains
    input logic [Bands-1:0]                      sample_clk_i,
    // Each bit resets its own band asynchronously and is synchronized into the core by the front
    // end, so the vector is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic [Bands-1:0]                      sample_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [Bands-1:0]                      rf_valid_i,
    input logic [Bands-1:0][SampleRailWidth-1:0] rf_i_i,
    input logic [Bands-1:0][SampleRailWidth-1:0] rf_q_i,

    // core domain
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  axil_req_t                     axil_req_i,
    output axil_rsp_t                     axil_rsp_o,
    output axi_req_t                      axi_req_o,
    input  axi_rsp_t                      axi_rsp_i,
    input  logic      [       Events-1:0] event_i,
    output logic                          pps_o,
    output logic      [PpsErrorWidth-1:0] pps_error_o,
    output logic      [     IrqLines-1:0] irq_o
);

  localparam int unsigned LanesPerBand = CFG.lanes_per_band;
  localparam int unsigned Lanes = Bands * LanesPerBand;
  localparam int unsigned Channels = nen_channels(CFG);
  localparam int unsigned Rings = CFG.record_rings;
  localparam int unsigned RecordPorts = 4;
  localparam int unsigned CodePorts = Lanes + 2;
  localparam int unsigned CodePortAcq = Lanes;
  localparam int unsigned CodePortHost = Lanes + 1;
  localparam int unsigned RegBlocks = 4;  // general, channels, acquisition, tracking

  // ==========================================================================
  // LANE PORTS OF THE BANDS
  // ==========================================================================
  // Every handshake between a lane and a shared unit crosses a register slice, so these are the
  // lane ends and the signals of the next section are the ends at the shared units.
  logic          [      Lanes-1:0] lane_cmd_valid;
  logic          [      Lanes-1:0] lane_cmd_ready;
  nco_cmd_t      [      Lanes-1:0] lane_cmd;
  logic          [      Lanes-1:0] lane_outcome_valid;
  logic          [      Lanes-1:0] lane_outcome_ready;
  cmd_status_t   [      Lanes-1:0] lane_outcome;
  logic          [      Lanes-1:0] lane_update_valid;
  loop_update_t                    lane_update;
  logic          [      Lanes-1:0] lane_commit_valid;
  logic          [      Lanes-1:0] lane_commit_ready;
  chan_commit_t                    lane_commit;
  logic          [      Lanes-1:0] lane_epoch_valid;
  logic          [      Lanes-1:0] lane_epoch_ready;
  lane_epoch_t   [      Lanes-1:0] lane_epoch;
  logic          [      Lanes-1:0] lane_latch_valid;
  logic          [      Lanes-1:0] lane_latch_ready;
  epoch_latch_t  [      Lanes-1:0] lane_latch;
  logic          [      Lanes-1:0] lane_dump_valid;
  logic          [      Lanes-1:0] lane_dump_ready;
  dump_t         [      Lanes-1:0] lane_dump;
  logic          [      Lanes-1:0] lane_code_valid;
  logic          [      Lanes-1:0] lane_code_ready;
  code_ram_req_t [      Lanes-1:0] lane_code_req;
  code_ram_rsp_t [      Lanes-1:0] lane_code_rsp;

  // ==========================================================================
  // SHARED-UNIT PORTS, ONE ENTRY PER LANE
  // ==========================================================================
  logic          [      Lanes-1:0] cmd_valid;
  logic          [      Lanes-1:0] cmd_ready;
  nco_cmd_t                        cmd                [Lanes];
  logic          [      Lanes-1:0] status_valid;
  logic          [      Lanes-1:0] status_ready;
  cmd_status_t                     status             [Lanes];
  logic          [      Lanes-1:0] commit_valid;
  logic          [      Lanes-1:0] commit_ready;
  chan_commit_t                    commit;
  logic          [      Lanes-1:0] epoch_valid;
  logic          [      Lanes-1:0] epoch_ready;
  lane_epoch_t   [      Lanes-1:0] epoch;
  logic          [      Lanes-1:0] dump_valid;
  logic          [      Lanes-1:0] dump_ready;
  dump_t         [      Lanes-1:0] dump;

  logic          [  CodePorts-1:0] code_req_valid;
  logic          [  CodePorts-1:0] code_req_ready;
  code_ram_req_t [  CodePorts-1:0] code_req;
  code_ram_rsp_t [  CodePorts-1:0] code_rsp;

  // per band
  fe_cfg_t       [      Bands-1:0] fe_cfg;
  logic          [      Bands-1:0] fe_commit;
  logic          [      Bands-1:0] fe_clear;
  fe_status_t    [      Bands-1:0] fe_status;
  smem_status_t  [      Bands-1:0] smem_status;
  logic          [      Bands-1:0] published_valid;
  block_num_t    [      Bands-1:0] published_block;
  logic          [      Bands-1:0] overrun;
  logic          [      Bands-1:0] time_lost;
  logic          [      Bands-1:0] fe_valid;
  fe_sample_t    [      Bands-1:0] fe_sample;
  ring_rd_req_t  [      Bands-1:0] acq_ring_req;
  ring_rd_rsp_t  [      Bands-1:0] acq_ring_rsp;
  logic          [      Bands-1:0] acq_hold_valid;
  block_num_t    [      Bands-1:0] acq_hold_block;
  logic          [      Lanes-1:0] latch_valid;
  logic          [      Lanes-1:0] latch_ready;
  epoch_latch_t  [      Lanes-1:0] latch;
  dump_t                           merged_lock;
  logic                            merged_lock_valid;
  logic                            lock_ready;
  logic          [RecordPorts-1:0] rec_ready;

  // The PPS edge reaches the registers through the time status, and stale dumps are only
  // counted by channel-blind registers.
  /* verilator lint_off UNUSEDSIGNAL */
  channel_t                        loop_stale_channel;
  logic                            pps_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  // shared
  loop_update_t                    update;
  logic                            update_any;
  epoch_sched_t                    epoch_sched;
  epoch_status_t                   epoch_status;
  time_t                           time_now;

  // ==========================================================================
  // BANDS
  // ==========================================================================
  for (genvar b = 0; b < Bands; b++) begin : g_band
    localparam int unsigned First = b * LanesPerBand;

    nen_band #(
        .CFG (CFG),
        .BAND(b)
    ) u_band (
        .sample_clk_i        (sample_clk_i[b]),
        .sample_rst_ni       (sample_rst_ni[b]),
        .rf_valid_i          (rf_valid_i[b]),
        .rf_i_i              (rf_i_i[b]),
        .rf_q_i              (rf_q_i[b]),
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .fe_cfg_i            (fe_cfg[b]),
        .fe_commit_i         (fe_commit[b]),
        .fe_clear_i          (fe_clear[b]),
        .fe_status_o         (fe_status[b]),
        .smem_status_o       (smem_status[b]),
        .published_valid_o   (published_valid[b]),
        .published_block_o   (published_block[b]),
        .overrun_o           (overrun[b]),
        .time_lost_o         (time_lost[b]),
        .fe_valid_o          (fe_valid[b]),
        .fe_sample_o         (fe_sample[b]),
        .acq_req_i           (acq_ring_req[b]),
        .acq_rsp_o           (acq_ring_rsp[b]),
        .hold_valid_i        (acq_hold_valid[b]),
        .hold_block_i        (acq_hold_block[b]),
        .cmd_valid_i         (lane_cmd_valid[First+:LanesPerBand]),
        .cmd_ready_o         (lane_cmd_ready[First+:LanesPerBand]),
        .cmd_i               (lane_cmd[First+:LanesPerBand]),
        .status_valid_o      (lane_outcome_valid[First+:LanesPerBand]),
        .status_ready_i      (lane_outcome_ready[First+:LanesPerBand]),
        .status_o            (lane_outcome[First+:LanesPerBand]),
        .update_valid_i      (lane_update_valid[First+:LanesPerBand]),
        .update_i            (lane_update),
        .commit_valid_i      (lane_commit_valid[First+:LanesPerBand]),
        .commit_ready_o      (lane_commit_ready[First+:LanesPerBand]),
        .commit_i            (lane_commit),
        .epoch_valid_i       (lane_epoch_valid[First+:LanesPerBand]),
        .epoch_ready_o       (lane_epoch_ready[First+:LanesPerBand]),
        .epoch_i             (lane_epoch[First+:LanesPerBand]),
        .latch_valid_o       (lane_latch_valid[First+:LanesPerBand]),
        .latch_ready_i       (lane_latch_ready[First+:LanesPerBand]),
        .latch_o             (lane_latch[First+:LanesPerBand]),
        .dump_valid_o        (lane_dump_valid[First+:LanesPerBand]),
        .dump_ready_i        (lane_dump_ready[First+:LanesPerBand]),
        .dump_o              (lane_dump[First+:LanesPerBand]),
        .code_ram_req_valid_o(lane_code_valid[First+:LanesPerBand]),
        .code_ram_req_ready_i(lane_code_ready[First+:LanesPerBand]),
        .code_ram_req_o      (lane_code_req[First+:LanesPerBand]),
        .code_ram_rsp_i      (lane_code_rsp[First+:LanesPerBand])
    );

    for (genvar l = First; l < First + LanesPerBand; l++) begin : g_epoch
      assign epoch[l].number = epoch_sched.number;
      assign epoch[l].index  = (b == 0) ? epoch_sched.band0_index : epoch_sched.band1_index;
    end
  end

  // ==========================================================================
  // REGISTER SLICES BETWEEN THE LANES AND THE SHARED UNITS
  // ==========================================================================
  nen_lane_crossing #(
      .CFG(CFG)
  ) u_crossing (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lane_cmd_valid_o(lane_cmd_valid),
      .lane_cmd_ready_i(lane_cmd_ready),
      .lane_cmd_o(lane_cmd),
      .lane_status_valid_i(lane_outcome_valid),
      .lane_status_ready_o(lane_outcome_ready),
      .lane_status_i(lane_outcome),
      .lane_update_valid_o(lane_update_valid),
      .lane_update_o(lane_update),
      .lane_commit_valid_o(lane_commit_valid),
      .lane_commit_ready_i(lane_commit_ready),
      .lane_commit_o(lane_commit),
      .lane_epoch_valid_o(lane_epoch_valid),
      .lane_epoch_ready_i(lane_epoch_ready),
      .lane_epoch_o(lane_epoch),
      .lane_latch_valid_i(lane_latch_valid),
      .lane_latch_ready_o(lane_latch_ready),
      .lane_latch_i(lane_latch),
      .lane_dump_valid_i(lane_dump_valid),
      .lane_dump_ready_o(lane_dump_ready),
      .lane_dump_i(lane_dump),
      .lane_code_valid_i(lane_code_valid),
      .lane_code_ready_o(lane_code_ready),
      .lane_code_req_i(lane_code_req),
      .lane_code_rsp_o(lane_code_rsp),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .status_valid_o(status_valid),
      .status_ready_i(status_ready),
      .status_o(status),
      .update_valid_i(update_any),
      .update_i(update),
      .commit_valid_i(commit_valid),
      .commit_ready_o(commit_ready),
      .commit_i(commit),
      .epoch_valid_i(epoch_valid),
      .epoch_ready_o(epoch_ready),
      .epoch_i(epoch),
      .latch_valid_o(latch_valid),
      .latch_ready_i(latch_ready),
      .latch_o(latch),
      .dump_valid_o(dump_valid),
      .dump_ready_i(dump_ready),
      .dump_o(dump),
      .code_valid_o(code_req_valid[Lanes-1:0]),
      .code_ready_i(code_req_ready[Lanes-1:0]),
      .code_req_o(code_req[Lanes-1:0]),
      .code_rsp_i(code_rsp[Lanes-1:0])
  );

  // ==========================================================================
  // CODE RAM
  // ==========================================================================
  nen_code_ram #(
      .CFG(CFG)
  ) u_code_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(code_req_valid),
      .req_ready_o(code_req_ready),
      .req_i      (code_req),
      .rsp_o      (code_rsp)
  );

  // ==========================================================================
  // DUMP MERGE AND LOOP ENGINE
  // ==========================================================================
  dump_t            merged_loop;
  logic             merged_loop_valid;
  logic             loop_ready;
  dump_t            merged_dma;
  logic             merged_dma_valid;
  logic             loop_commit_valid;
  logic             loop_commit_ready;
  loop_commit_t     loop_commit;
  logic             loop_coef_valid;
  logic             loop_coef_ready;
  loop_coef_write_t loop_coef;
  logic             loop_stale;

  nen_dump_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_dump_i (dump),
      .lane_valid_i(dump_valid),
      .lane_ready_o(dump_ready),
      .loop_dump_o (merged_loop),
      .loop_valid_o(merged_loop_valid),
      .loop_ready_i(loop_ready),
      .lock_dump_o (merged_lock),
      .lock_valid_o(merged_lock_valid),
      .lock_ready_i(lock_ready),
      .dma_dump_o  (merged_dma),
      .dma_valid_o (merged_dma_valid)
  );

  nen_loop #(
      .CFG(CFG)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dump_valid_i   (merged_loop_valid),
      .dump_ready_o   (loop_ready),
      .dump_i         (merged_loop),
      .update_valid_o (update_any),
      .update_o       (update),
      .commit_valid_i (loop_commit_valid),
      .commit_ready_o (loop_commit_ready),
      .commit_i       (loop_commit),
      .coef_valid_i   (loop_coef_valid),
      .coef_ready_o   (loop_coef_ready),
      .coef_i         (loop_coef),
      .stale_valid_o  (loop_stale),
      .stale_channel_o(loop_stale_channel)
  );

  // ==========================================================================
  // TIME BASE AND EPOCH SCHEDULE
  // ==========================================================================
  time_cfg_t    time_cfg;
  time_commit_t time_commit;
  time_status_t time_status;
  logic         time_rec_valid;
  logic         time_rec_ready;
  record_t      time_rec;
  logic         epoch_advance;

  nen_time #(
      .CFG(CFG)
  ) u_time (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (time_cfg),
      .commit_i       (time_commit),
      .time_o         (time_now),
      .pps_o          (pps_o),
      .pps_edge_o     (pps_edge),
      .pps_error_o    (pps_error_o),
      .status_o       (time_status),
      .event_i        (event_i),
      .rec_valid_o    (time_rec_valid),
      .rec_ready_i    (time_rec_ready),
      .rec_o          (time_rec),
      .epoch_o        (epoch_sched),
      .epoch_advance_i(epoch_advance)
  );

  // Every lane takes each epoch once, and the schedule moves on when all of them have it.
  // Lanes of a band that the gatherer reports absent are neither offered the epoch nor waited
  // for. After a band reset such a lane can hold an old epoch whose sample its band will not
  // reach, and waiting for it would stop the epochs of both bands.
  //
  // An epoch is offered to a band's lanes only once the band's front end has reached the block
  // before the one that holds the band's epoch sample. A lane with no context to latch takes an
  // epoch at once, so without this the schedule would run ahead of the samples and the gatherer
  // would write epochs long before their sample. A band that has delivered no sample since the
  // reset is not held back. The schedule forms a new index in two steps while it is not valid,
  // so the due flag is taken only from a valid index, and an epoch is first offered in the
  // cycle after it becomes valid.
  //
  // No epoch is offered while the gatherer holds it back, which it does until the buffer of the
  // previous epoch is free. A lane and its crossing slice queue up to three epochs, and the
  // gatherer takes a buffer for each one when it is presented, so without the hold the schedule
  // runs ahead of a band that has not started and the gatherer drops the epochs that find both
  // of its buffers busy.
  logic                   epoch_hold;
  logic       [Lanes-1:0] epoch_taken_q;
  logic       [Lanes-1:0] epoch_taken;
  logic       [Lanes-1:0] epoch_skip;
  logic       [Lanes-1:0] epoch_wait;
  logic       [Bands-1:0] band_started_q;
  block_num_t [Bands-1:0] band_next_block_q;  // block after the front end's current one
  logic       [Bands-1:0] epoch_due_q;

  for (genvar b = 0; b < Bands; b++) begin : g_epoch_due
    block_num_t epoch_block;

    assign epoch_block = block_num_t'(epoch[b*LanesPerBand].index >> BlockOffsetWidth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        band_started_q[b]    <= 1'b0;
        band_next_block_q[b] <= '0;
        epoch_due_q[b]       <= 1'b0;
      end else begin
        if (fe_valid[b]) begin
          band_started_q[b]    <= 1'b1;
          band_next_block_q[b] <= block_num_t'(fe_sample[b].index >> BlockOffsetWidth) + 1'b1;
        end
        epoch_due_q[b] <= epoch_sched.valid &&
            (!band_started_q[b] || (band_next_block_q[b] >= epoch_block));
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_epoch_skip
    assign epoch_skip[l] = epoch_status.band_absent[l/LanesPerBand];
    assign epoch_wait[l] = !epoch_due_q[l/LanesPerBand] || epoch_hold;
  end

  assign epoch_valid   = epoch_sched.valid ? ~(epoch_taken_q | epoch_skip | epoch_wait) : '0;
  assign epoch_taken   = epoch_taken_q | epoch_skip | (epoch_valid & epoch_ready);
  assign epoch_advance = epoch_sched.valid && (&epoch_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_taken_q <= '0;
    end else if (!epoch_sched.valid || epoch_advance) begin
      epoch_taken_q <= '0;
    end else begin
      epoch_taken_q <= epoch_taken;
    end
  end

  // ==========================================================================
  // EPOCH SAMPLE ENTRY AND EPOCH GATHERER
  // ==========================================================================
  ring_cfg_t                   ring_cfg        [Rings];
  ring_status_t                ring_status     [Rings];
  epoch_entry_t [   Bands-1:0] epoch_entry;
  epoch_skew_t                 epoch_skew;
  logic         [Channels-1:0] locked;
  logic                        epoch_rec_valid;
  record_t                     epoch_rec;

  nen_time_entry u_time_entry (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_now),
      .load_i        (time_commit.epoch),
      .epoch_i       (epoch_sched),
      .period_i      (time_cfg.epoch_period),
      .sample_valid_i(fe_valid),
      .sample_i      (fe_sample),
      .entry_o       (epoch_entry),
      .skew_o        (epoch_skew)
  );

  nen_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .latch_valid_i (latch_valid),
      .latch_ready_o (latch_ready),
      .latch_i       (latch),
      .epoch_i       (epoch_sched),
      .offer_hold_o  (epoch_hold),
      .entry_i       (epoch_entry),
      .skew_i        (epoch_skew),
      .epoch_commit_i(time_commit.epoch),
      .time_lost_i   (time_lost),
      .locked_i      (locked),
      .ring_cfg_i    (ring_cfg[int'(RingMeasurement)]),
      .ring_status_i (ring_status[int'(RingMeasurement)]),
      .rec_valid_o   (epoch_rec_valid),
      .rec_ready_i   (rec_ready[0]),
      .rec_o         (epoch_rec),
      .status_o      (epoch_status)
  );

  // ==========================================================================
  // RECORDS AND COMMAND QUEUE
  // ==========================================================================
  logic        [RecordPorts-1:0] rec_valid;
  record_t                       rec                [RecordPorts];
  logic                          cmd_push;
  nco_cmd_t                      cmd_push_data;
  logic                          cmd_push_done;
  logic                          cmd_push_ok;
  logic                          cmd_status_valid;
  cmd_status_t                   cmd_status;
  logic                          cmd_status_pop;
  cmd_level_t                    cmd_level;
  logic                          cmd_status_event;
  logic                          cmd_reject_event;
  logic                          chan_event_valid;
  channel_t                      chan_event_channel;
  logic                          chan_event_done;
  logic                          chan_hold_valid;
  channel_t                      chan_hold_channel;

  logic                          acq_rec_valid;
  record_t                       acq_rec;
  logic                          lock_rec_valid;
  record_t                       lock_rec;

  // ports in order: measurement, event, acquisition, bits
  assign rec_valid = {lock_rec_valid, acq_rec_valid, time_rec_valid, epoch_rec_valid};
  assign time_rec_ready = rec_ready[1];
  assign rec[0] = epoch_rec;
  assign rec[1] = time_rec;
  assign rec[2] = acq_rec;
  assign rec[3] = lock_rec;

  nen_dma #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dump_valid_i        (merged_dma_valid),
      .dump_i              (merged_dma),
      .rec_valid_i         (rec_valid),
      .rec_ready_o         (rec_ready),
      .rec_i               (rec),
      .ring_cfg_i          (ring_cfg),
      .ring_status_o       (ring_status),
      .axi_req_o           (axi_req_o),
      .axi_rsp_i           (axi_rsp_i),
      .cmd_push_i          (cmd_push),
      .cmd_i               (cmd_push_data),
      .cmd_push_done_o     (cmd_push_done),
      .cmd_push_ok_o       (cmd_push_ok),
      .cmd_status_valid_o  (cmd_status_valid),
      .cmd_status_o        (cmd_status),
      .cmd_status_pop_i    (cmd_status_pop),
      .cmd_level_o         (cmd_level),
      .cmd_status_event_o  (cmd_status_event),
      .cmd_reject_event_o  (cmd_reject_event),
      .lane_cmd_valid_o    (cmd_valid),
      .lane_cmd_ready_i    (cmd_ready),
      .lane_cmd_o          (cmd),
      .lane_status_valid_i (status_valid),
      .lane_status_ready_o (status_ready),
      .lane_status_i       (status),
      .chan_event_valid_i  (chan_event_valid),
      .chan_event_channel_i(chan_event_channel),
      .chan_event_done_o   (chan_event_done),
      .chan_hold_valid_i   (chan_hold_valid),
      .chan_hold_channel_i (chan_hold_channel),
      .band_time_lost_i    (time_lost)
  );

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  axil_req_t block_req[RegBlocks];
  axil_rsp_t block_rsp[RegBlocks];

  nen_axil_demux #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .SLAVES    (RegBlocks),
      .BASE      ({32'h0003_0000, 32'h0002_0000, 32'h0001_0000, 32'h0000_0000}),
      .SIZE      ({4{32'h0001_0000}})
  ) u_demux (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .host_req_i (axil_req_i),
      .host_rsp_o (axil_rsp_o),
      .slave_req_o(block_req),
      .slave_rsp_i(block_rsp)
  );

  nen_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .axil_req_i        (block_req[0]),
      .axil_rsp_o        (block_rsp[0]),
      .irq_o             (irq_o[2:0]),
      .time_cfg_o        (time_cfg),
      .time_commit_o     (time_commit),
      .time_status_i     (time_status),
      .ring_cfg_o        (ring_cfg),
      .ring_status_i     (ring_status),
      .cmd_push_o        (cmd_push),
      .cmd_o             (cmd_push_data),
      .cmd_push_done_i   (cmd_push_done),
      .cmd_push_ok_i     (cmd_push_ok),
      .cmd_status_valid_i(cmd_status_valid),
      .cmd_status_i      (cmd_status),
      .cmd_status_pop_o  (cmd_status_pop),
      .cmd_level_i       (cmd_level),
      .cmd_status_event_i(cmd_status_event),
      .cmd_reject_event_i(cmd_reject_event)
  );

  nen_regs_chan #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs_chan (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .axil_req_i          (block_req[1]),
      .axil_rsp_o          (block_rsp[1]),
      .fe_cfg_o            (fe_cfg),
      .fe_commit_o         (fe_commit),
      .fe_clear_o          (fe_clear),
      .fe_status_i         (fe_status),
      .smem_status_i       (smem_status),
      .published_valid_i   (published_valid),
      .published_block_i   (published_block),
      .time_lost_i         (time_lost),
      .overrun_i           (overrun),
      .commit_valid_o      (commit_valid),
      .commit_ready_i      (commit_ready),
      .commit_o            (commit),
      .chan_event_valid_o  (chan_event_valid),
      .chan_event_channel_o(chan_event_channel),
      .chan_event_done_i   (chan_event_done),
      .chan_hold_valid_o   (chan_hold_valid),
      .chan_hold_channel_o (chan_hold_channel),
      .loop_commit_valid_o (loop_commit_valid),
      .loop_commit_ready_i (loop_commit_ready),
      .loop_commit_o       (loop_commit),
      .loop_coef_valid_o   (loop_coef_valid),
      .loop_coef_ready_i   (loop_coef_ready),
      .loop_coef_o         (loop_coef),
      .loop_stale_i        (loop_stale),
      .irq_o               (irq_o[3]),
      .code_ram_req_valid_o(code_req_valid[CodePortHost]),
      .code_ram_req_ready_i(code_req_ready[CodePortHost]),
      .code_ram_req_o      (code_req[CodePortHost]),
      .code_ram_rsp_i      (code_rsp[CodePortHost])
  );

  // ==========================================================================
  // ACQUISITION
  // ==========================================================================
  logic          acq_code_valid;
  logic          acq_code_ready;
  code_ram_req_t acq_code_req;
  code_ram_rsp_t acq_code_rsp;

  nen_acq #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_acq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axil_req_i       (block_req[2]),
      .axil_rsp_o       (block_rsp[2]),
      .irq_o            (irq_o[4]),
      .ring_req_o       (acq_ring_req),
      .ring_rsp_i       (acq_ring_rsp),
      .hold_valid_o     (acq_hold_valid),
      .hold_block_o     (acq_hold_block),
      .published_valid_i(published_valid),
      .published_block_i(published_block),
      .band_reset_i     (time_lost),
      .code_req_valid_o (acq_code_valid),
      .code_req_ready_i (acq_code_ready),
      .code_req_o       (acq_code_req),
      .code_rsp_i       (acq_code_rsp),
      .rec_valid_o      (acq_rec_valid),
      .rec_ready_i      (rec_ready[2]),
      .rec_o            (acq_rec)
  );

  // The acquisition replica sits apart from the code RAM like a lane, so its port is sliced too.
  nen_slice_grant #(
      .req_t(code_ram_req_t),
      .rsp_t(code_ram_rsp_t)
  ) u_acq_code_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acq_code_valid),
      .in_ready_o (acq_code_ready),
      .in_req_i   (acq_code_req),
      .in_rsp_o   (acq_code_rsp),
      .out_valid_o(code_req_valid[CodePortAcq]),
      .out_ready_i(code_req_ready[CodePortAcq]),
      .out_req_o  (code_req[CodePortAcq]),
      .out_rsp_i  (code_rsp[CodePortAcq])
  );

  // ==========================================================================
  // LOCK DETECTION
  // ==========================================================================
  nen_lock #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_lock (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dump_valid_i  (merged_lock_valid),
      .dump_ready_o  (lock_ready),
      .dump_i        (merged_lock),
      .rec_valid_o   (lock_rec_valid),
      .rec_ready_i   (rec_ready[3]),
      .rec_o         (lock_rec),
      .axil_req_i    (block_req[3]),
      .axil_rsp_o    (block_rsp[3]),
      .epoch_status_i(epoch_status),
      .locked_o      (locked),
      .irq_o         (irq_o[5])
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  EpochAdvanceOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_advance |=> !epoch_advance);

  // The due flag of an offer comes from a whole index, the one presented in the cycle before.
  logic          sched_valid_past_q;
  sample_index_t band0_index_past_q;
  sample_index_t band1_index_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_valid_past_q <= 1'b0;
      band0_index_past_q <= '0;
      band1_index_past_q <= '0;
    end else begin
      sched_valid_past_q <= epoch_sched.valid;
      band0_index_past_q <= epoch_sched.band0_index;
      band1_index_past_q <= epoch_sched.band1_index;
    end
  end

  EpochOfferFromWholeIndex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_valid != '0 |-> sched_valid_past_q &&
      band0_index_past_q == epoch_sched.band0_index &&
      band1_index_past_q == epoch_sched.band1_index);

  for (genvar g = 0; g < Lanes; g++) begin : g_sva
    EpochHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        epoch_valid[g] && !epoch_ready[g] && !epoch_advance |=>
        epoch_valid[g] || !epoch_sched.valid || epoch_skip[g] || epoch_wait[g]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
