// Context RAM of one lane and its fixed-priority arbiter, one access per cycle.
module nen_chctx_arb
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    localparam int unsigned Contexts = CFG.contexts_per_lane,
    localparam int unsigned RamWidth = 256
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // requests, highest priority first
    input  logic                             req_update_i,
    input  logic                             req_notify_i,
    input  logic                             req_flush_i,
    input  logic                             req_loss_i,
    input  logic                             req_close_i,
    input  logic                             req_write_i,
    input  logic                             req_epoch_i,
    input  logic                             req_load_i,
    input  logic                             req_skip_i,
    input  logic                             req_commit_i,
    input  logic                             req_insert_i,
    output logic                             grant_update_o,
    output logic                             grant_notify_o,
    output logic                             grant_flush_o,
    output logic                             grant_loss_o,
    output logic                             grant_close_o,
    output logic                             grant_write_o,
    output logic                             grant_epoch_o,
    output logic                             grant_load_o,
    output logic                             grant_skip_o,
    output logic                             grant_commit_o,
    output logic                             grant_insert_o,
    // access of each request
    input  context_t                         update_ctx_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the channel and generation are checked by the caller
    input  loop_update_t                     update_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             flush_slot_i,
    input  context_t                         flush_ctx_i,
    input  logic         [LaneWordWidth-1:0] write_word_i,
    input  context_t                         write_ctx_i,
    input  logic         [     RamWidth-1:0] write_data_i,
    input  logic         [LaneWordWidth-1:0] load_word_i,
    input  context_t                         load_ctx_i,
    input  logic                             commit_here_i,
    input  context_t                         commit_ctx_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the channel is decoded by the caller
    input  chan_commit_t                     commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             insert_write_i,  // the command takes a slot
    input  logic                             insert_slot_i,
    input  context_t                         insert_ctx_i,
    input  nco_cmd_t                         insert_i,
    // read data, one cycle after a read grant
    output logic         [     RamWidth-1:0] rdata_o
);

  localparam int unsigned RamWords = Contexts * LaneContextWords;
  localparam int unsigned AddrWidth = $clog2(RamWords);
  localparam int unsigned Requests = 11;

  typedef logic [LaneWordWidth-1:0] word_t;
  typedef logic [RamWidth-1:0] ram_word_t;

  function automatic logic [AddrWidth-1:0] ram_addr(word_t word, context_t ctx);
    return AddrWidth'(word) * AddrWidth'(Contexts) + AddrWidth'(ctx);
  endfunction

  // PRIORITY
  logic [Requests-1:0] requests;
  logic [Requests-1:0] grants;

  assign requests = {
    req_insert_i,
    req_commit_i,
    req_skip_i,
    req_load_i,
    req_epoch_i,
    req_write_i,
    req_close_i,
    req_loss_i,
    req_flush_i,
    req_notify_i,
    req_update_i
  };
  assign grants = requests & (~requests + Requests'(1));
  assign {grant_insert_o, grant_commit_o, grant_skip_o, grant_load_o, grant_epoch_o, grant_write_o,
          grant_close_o, grant_loss_o, grant_flush_o, grant_notify_o, grant_update_o} = grants;

  // RAM
  logic                      ram_req;
  logic                      ram_we;
  logic      [AddrWidth-1:0] ram_addr_sel;
  ram_word_t                 ram_wdata;

  nen_ram_sp #(
      .WORDS (RamWords),
      .data_t(ram_word_t)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr_sel),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // PORT
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr_sel = '0;
    ram_wdata = '0;
    if (grant_update_o) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr_sel = ram_addr(LaneWordUpdate, update_ctx_i);
      ram_wdata = RamWidth'({update_i.carr_correction, update_i.code_correction});
    end else if (grant_flush_o) begin
      ram_req = 1'b1;
      ram_addr_sel = ram_addr(flush_slot_i ? LaneWordSlot1 : LaneWordSlot0, flush_ctx_i);
    end else if (grant_write_o) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr_sel = ram_addr(write_word_i, write_ctx_i);
      ram_wdata = write_data_i;
    end else if (grant_load_o) begin
      ram_req = 1'b1;
      ram_addr_sel = ram_addr(load_word_i, load_ctx_i);
    end else if (grant_commit_o && commit_here_i && commit_i.action != CommitStop) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
      if (commit_i.action == CommitStart) begin
        ram_addr_sel = ram_addr(LaneWordCode, commit_ctx_i);
        ram_wdata = RamWidth'(commit_i.cfg.code);
      end else begin
        ram_addr_sel = ram_addr(LaneWordSetup, commit_ctx_i);
        ram_wdata = RamWidth'({commit_i.cfg.int_periods, commit_i.cfg.tap_offset});
      end
    end else if (grant_insert_o && insert_write_i) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr_sel = ram_addr(insert_slot_i ? LaneWordSlot1 : LaneWordSlot0, insert_ctx_i);
      ram_wdata = RamWidth'(insert_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OneGrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grants));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
