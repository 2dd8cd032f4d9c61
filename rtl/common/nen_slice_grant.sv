// Register slice for a request and grant port whose response follows the grant at a fixed latency.
module nen_slice_grant #(
    parameter type req_t = logic [31:0],
    parameter type rsp_t = logic [31:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // requester side
    input  logic in_valid_i,
    output logic in_ready_o,
    input  req_t in_req_i,
    output rsp_t in_rsp_o,

    // arbiter side
    output logic out_valid_o,
    input  logic out_ready_i,
    output req_t out_req_o,
    input  rsp_t out_rsp_i
);

  logic request_q;  // request offered to the arbiter
  req_t req_q;
  logic grant_q;  // grant on its way to the requester
  rsp_t rsp_q;
  logic load;

  // The requester holds its request until the registered grant arrives. The copy is taken only
  // when no request or grant of this port is in flight, so the held request is never taken
  // twice, and the response stage restores the arbiter's read latency as seen from the grant.
  assign load = in_valid_i && !request_q && !grant_q;
  assign out_valid_o = request_q;
  assign out_req_o = req_q;
  assign in_ready_o = grant_q;
  assign in_rsp_o = rsp_q;

  // REQUEST AND GRANT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      grant_q   <= 1'b0;
    end else begin
      grant_q <= request_q && out_ready_i;
      if (load) begin
        request_q <= 1'b1;
      end else if (out_ready_i) begin
        request_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q <= in_req_i;
    end
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= out_rsp_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_req_i
  ));

  GrantMatchesRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |-> in_valid_i && in_req_i == req_q);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
