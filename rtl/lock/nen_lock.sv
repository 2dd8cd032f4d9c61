// Lock detection unit: phase lock, carrier-to-noise density, bit sync and data bits of every channel.
module nen_lock
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type dump_t = nen_pkg::dump_t,
    parameter type record_t = nen_pkg::record_t,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         dump_valid_i,
    output logic                         dump_ready_o,
    input  dump_t                        dump_i,
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output record_t                      rec_o,
    input  axil_req_t                    axil_req_i,
    output axil_rsp_t                    axil_rsp_o,
    input  epoch_status_t                epoch_status_i,
    output logic          [Channels-1:0] locked_o,
    output logic                         irq_o
);

  lock_chan_cfg_t chan_cfg[Channels];
  lock_cfg_t cfg;
  logic result_valid;
  lock_result_t result;

  nen_lock_core #(
      .CFG     (CFG),
      .dump_t  (dump_t),
      .record_t(record_t)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dump_valid_i  (dump_valid_i),
      .dump_ready_o  (dump_ready_o),
      .dump_i        (dump_i),
      .chan_cfg_i    (chan_cfg),
      .cfg_i         (cfg),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .rec_o         (rec_o),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  nen_lock_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axil_req_i    (axil_req_i),
      .axil_rsp_o    (axil_rsp_o),
      .chan_cfg_o    (chan_cfg),
      .cfg_o         (cfg),
      .result_valid_i(result_valid),
      .result_i      (result),
      .epoch_status_i(epoch_status_i),
      .locked_o      (locked_o),
      .irq_o         (irq_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  IdleInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !dump_ready_o && !rec_valid_o);

  IrqKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({irq_o, locked_o}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
