// Synthesized netlist of the top behind the top's own parameters and ports.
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
    input  logic      [        Bands-1:0]                      sample_clk_i,
    input  logic      [        Bands-1:0]                      sample_rst_ni,
    input  logic      [        Bands-1:0]                      rf_valid_i,
    input  logic      [        Bands-1:0][SampleRailWidth-1:0] rf_i_i,
    input  logic      [        Bands-1:0][SampleRailWidth-1:0] rf_q_i,
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  axil_req_t                                          axil_req_i,
    output axil_rsp_t                                          axil_rsp_o,
    output axi_req_t                                           axi_req_o,
    input  axi_rsp_t                                           axi_rsp_i,
    input  logic      [       Events-1:0]                      event_i,
    output logic                                               pps_o,
    output logic      [PpsErrorWidth-1:0]                      pps_error_o,
    output logic      [     IrqLines-1:0]                      irq_o
);

  nen_top_netlist u_netlist (
      .sample_clk_i (sample_clk_i),
      .sample_rst_ni(sample_rst_ni),
      .rf_valid_i   (rf_valid_i),
      .rf_i_i       (rf_i_i),
      .rf_q_i       (rf_q_i),
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .event_i      (event_i),
      .pps_o        (pps_o),
      .pps_error_o  (pps_error_o),
      .irq_o        (irq_o)
  );

  // FRONT-END NETS OF THE RTL TOP
  // The epoch scenario's monitor reads these two nets, which synthesis renames. They are left
  // unknown, and that scenario is refused below.
  logic       [Bands-1:0] fe_valid = 'x;
  fe_sample_t [Bands-1:0] fe_sample = 'x;

  string                  scenario;

  // The netlist holds one configuration only, so a bench built for another one stops here.
  initial begin
    if (CFG != NEN_CFG_SMALL) $fatal(1, "the netlist was synthesized with NEN_CFG_SMALL");
    if ($value$plusargs("scenario=%s", scenario) && scenario == "epoch")
      $fatal(1, "the epoch scenario probes front-end nets that the netlist does not keep");
  end

endmodule
