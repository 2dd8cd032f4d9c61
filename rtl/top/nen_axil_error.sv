// AXI4-Lite slave that answers every access with SLVERR, for a register window whose block is absent.
module nen_axil_error
  import nen_pkg::*;
#(
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // addresses, data and strobes are ignored
    input  axil_req_t axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t axil_rsp_o
);

  logic running_q;  // no ready in reset or in the cycle it ends
  logic aw_taken_q;
  logic w_taken_q;
  logic b_valid_q;
  logic r_valid_q;
  logic aw_take;
  logic w_take;
  logic ar_take;

  assign aw_take = axil_rsp_o.aw_ready && axil_req_i.aw_valid;
  assign w_take  = axil_rsp_o.w_ready && axil_req_i.w_valid;
  assign ar_take = axil_rsp_o.ar_ready && axil_req_i.ar_valid;

  // RESPONSES
  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = running_q && !aw_taken_q && !b_valid_q;
    axil_rsp_o.w_ready = running_q && !w_taken_q && !b_valid_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = RespSlverr;
    axil_rsp_o.ar_ready = running_q && !r_valid_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r_resp = RespSlverr;
  end

  // CONTROL
  // A write is answered once both its address and its data are taken, in either order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      aw_taken_q <= 1'b0;
      w_taken_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      r_valid_q  <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if ((aw_taken_q || aw_take) && (w_taken_q || w_take)) begin
        aw_taken_q <= 1'b0;
        w_taken_q  <= 1'b0;
        b_valid_q  <= 1'b1;
      end else begin
        aw_taken_q <= aw_taken_q || aw_take;
        w_taken_q  <= w_taken_q || w_take;
        if (axil_req_i.b_ready) b_valid_q <= 1'b0;
      end
      if (ar_take) begin
        r_valid_q <= 1'b1;
      end else if (axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  NoResponseWithoutRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      b_valid_q
  ) |-> $past(
      aw_taken_q || aw_take
  ) && $past(
      w_taken_q || w_take
  ));

  WriteResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !axil_req_i.b_ready |=> b_valid_q);

  ReadResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !axil_req_i.r_ready |=> r_valid_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
