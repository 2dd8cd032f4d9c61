// Synthesized top started from an unknown state in Icarus, whose control outputs must be known
// from the first core cycle after reset.
`timescale 1ps / 1fs
`include "gate_fields.vh"

module tb_gate_reset;

  localparam int Bands = `GATE_BANDS;
  localparam int IrqLines = 6;
  localparam int ResetCycles = 40;
  localparam int CheckCycles = 1000;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Bands-1:0] sample_clk = '0;
  logic [Bands-1:0] sample_rst_n = '0;

  always #1302 clk = ~clk;
  always #10417 sample_clk[0] = ~sample_clk[0];
  always #10421 sample_clk[1] = ~sample_clk[1];

  // DUT
  logic [Bands-1:0] rf_valid = '0;
  logic [Bands*`GATE_RAIL_BITS-1:0] rf_i = '0;
  logic [Bands*`GATE_RAIL_BITS-1:0] rf_q = '0;
  logic [`GATE_AXIL_REQ_BITS-1:0] axil_req = '0;
  logic [`GATE_AXI_RSP_BITS-1:0] axi_rsp = '0;
  logic [`GATE_EVENTS-1:0] event_pins = '0;
  wire [`GATE_AXIL_RSP_BITS-1:0] axil_rsp;
  wire [`GATE_AXI_REQ_BITS-1:0] axi_req;
  wire pps;
  wire [`GATE_PPS_ERROR_BITS-1:0] pps_error;
  wire [IrqLines-1:0] irq;

  nen_top_netlist u_dut (
      .sample_clk_i (sample_clk),
      .sample_rst_ni(sample_rst_n),
      .rf_valid_i   (rf_valid),
      .rf_i_i       (rf_i),
      .rf_q_i       (rf_q),
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .event_i      (event_pins),
      .pps_o        (pps),
      .pps_error_o  (pps_error),
      .irq_o        (irq)
  );

  // CONTROL OUTPUTS
  wire [IrqLines+8:0] control = {
    pps,
    irq,
    axil_rsp[`GATE_AXIL_AW_READY],
    axil_rsp[`GATE_AXIL_W_READY],
    axil_rsp[`GATE_AXIL_B_VALID],
    axil_rsp[`GATE_AXIL_AR_READY],
    axil_rsp[`GATE_AXIL_R_VALID],
    axi_req[`GATE_AXI_AW_VALID],
    axi_req[`GATE_AXI_W_VALID],
    axi_req[`GATE_AXI_B_READY]
  };

  // RAM STAGE FLAGS AND MACRO ENABLES
  // The nets are listed from the converted netlist when the bench is built. The flags are read at
  // their flops, which hold them inverted.
  `include "gate_stage.vh"

  int checked = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    $display("in reset: pps %b irq %b axil aw_ready w_ready b_valid ar_ready r_valid %b",
             control[IrqLines+8], control[IrqLines+7:8], control[7:3],
             " axi aw_valid w_valid b_ready %b", control[2:0]);
    @(negedge clk);
    sample_rst_n = '1;
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      if ((^control) === 1'bx) begin
        $display("after reset: pps %b irq %b axil aw_ready w_ready b_valid ar_ready r_valid %b",
                 control[IrqLines+8], control[IrqLines+7:8], control[7:3],
                 " axi aw_valid w_valid b_ready %b", control[2:0]);
        $fatal(1, "control output unknown %0d cycles after reset", checked);
      end
      if ((^{stage_flags, macro_enables}) === 1'bx) begin
        $display("after reset: stage flags %b macro enables %b", stage_flags, macro_enables);
        $fatal(1, "RAM stage flag or macro enable unknown %0d cycles after reset", checked);
      end
      checked++;
    end
    $display("%0d control outputs, %0d RAM stage flags and %0d macro enables known",
             $bits(control), $bits(stage_flags), $bits(macro_enables),
             " in each of %0d cycles after reset", checked);
    $display("PASS");
    $finish;
  end

endmodule
