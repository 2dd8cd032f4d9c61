// Bit positions of the top's port fields, printed as defines for the Icarus reset bench.
module gate_fields;
  import nen_pkg::*;

  function automatic int unsigned lowest(logic [255:0] bits);
    for (int unsigned i = 0; i < 256; i++) if (bits[i]) return i;
    return 0;
  endfunction

  initial begin
    axil_rsp_t axil_rsp;
    axi_req_t  axi_req;

    // A field above bit 255 would read as bit 0.
    if ($bits(axil_rsp_t) > 256 || $bits(axi_req_t) > 256)
      $fatal(1, "port struct wider than 256 bits");

    // WIDTHS
    $display("`define GATE_AXIL_REQ_BITS %0d", $bits(axil_req_t));
    $display("`define GATE_AXIL_RSP_BITS %0d", $bits(axil_rsp_t));
    $display("`define GATE_AXI_REQ_BITS %0d", $bits(axi_req_t));
    $display("`define GATE_AXI_RSP_BITS %0d", $bits(axi_rsp_t));
    $display("`define GATE_BANDS %0d", NEN_CFG_SMALL.bands);
    $display("`define GATE_EVENTS %0d", NEN_CFG_SMALL.event_inputs);
    $display("`define GATE_RAIL_BITS %0d", SampleRailWidth);
    $display("`define GATE_PPS_ERROR_BITS %0d", PpsErrorWidth);

    // AXI4-LITE RESPONSE
    axil_rsp = '0;
    axil_rsp.aw_ready = 1'b1;
    $display("`define GATE_AXIL_AW_READY %0d", lowest(256'(axil_rsp)));
    axil_rsp = '0;
    axil_rsp.w_ready = 1'b1;
    $display("`define GATE_AXIL_W_READY %0d", lowest(256'(axil_rsp)));
    axil_rsp = '0;
    axil_rsp.b_valid = 1'b1;
    $display("`define GATE_AXIL_B_VALID %0d", lowest(256'(axil_rsp)));
    axil_rsp = '0;
    axil_rsp.ar_ready = 1'b1;
    $display("`define GATE_AXIL_AR_READY %0d", lowest(256'(axil_rsp)));
    axil_rsp = '0;
    axil_rsp.r_valid = 1'b1;
    $display("`define GATE_AXIL_R_VALID %0d", lowest(256'(axil_rsp)));

    // AXI4 MASTER
    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    $display("`define GATE_AXI_AW_VALID %0d", lowest(256'(axi_req)));
    axi_req = '0;
    axi_req.w_valid = 1'b1;
    $display("`define GATE_AXI_W_VALID %0d", lowest(256'(axi_req)));
    axi_req = '0;
    axi_req.b_ready = 1'b1;
    $display("`define GATE_AXI_B_READY %0d", lowest(256'(axi_req)));
    $finish;
  end

endmodule
