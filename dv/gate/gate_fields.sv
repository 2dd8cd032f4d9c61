// Bit positions of the top's port fields, printed as defines for the Icarus reset bench.
module gate_fields;
  import nen_pkg::*;

  function automatic int unsigned lowest(logic [255:0] bits);
    for (int unsigned i = 0; i < 256; i++) if (bits[i]) return i;
    return 0;
  endfunction

  function automatic void define(string name, int unsigned value);
    $display("`define GATE_%s %0d", name, value);
  endfunction

  // The field alone set in a cleared struct
`define GATE_FIELD(NAME, TYPE, FIELD) \
  begin \
    automatic TYPE value = '0; \
    value.FIELD = 1'b1; \
    define(NAME, lowest(256'(value))); \
  end

  initial begin
    // A field above bit 255 would read as bit 0.
    if ($bits(axil_rsp_t) > 256 || $bits(axi_req_t) > 256)
      $fatal(1, "port struct wider than 256 bits");

    // WIDTHS
    define("AXIL_REQ_BITS", $bits(axil_req_t));
    define("AXIL_RSP_BITS", $bits(axil_rsp_t));
    define("AXI_REQ_BITS", $bits(axi_req_t));
    define("AXI_RSP_BITS", $bits(axi_rsp_t));
    define("BANDS", NEN_CFG_SMALL.bands);
    define("EVENTS", NEN_CFG_SMALL.event_inputs);
    define("RAIL_BITS", SampleRailWidth);
    define("PPS_ERROR_BITS", PpsErrorWidth);

    // AXI4-LITE RESPONSE
    `GATE_FIELD("AXIL_AW_READY", axil_rsp_t, aw_ready)
    `GATE_FIELD("AXIL_W_READY", axil_rsp_t, w_ready)
    `GATE_FIELD("AXIL_B_VALID", axil_rsp_t, b_valid)
    `GATE_FIELD("AXIL_AR_READY", axil_rsp_t, ar_ready)
    `GATE_FIELD("AXIL_R_VALID", axil_rsp_t, r_valid)

    // AXI4 MASTER
    `GATE_FIELD("AXI_AW_VALID", axi_req_t, aw_valid)
    `GATE_FIELD("AXI_W_VALID", axi_req_t, w_valid)
    `GATE_FIELD("AXI_B_READY", axi_req_t, b_ready)
    $finish;
  end
`undef GATE_FIELD

endmodule
