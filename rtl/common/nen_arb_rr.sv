// Round-robin arbiter granting one requester per cycle.
module nen_arb_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] req_i,
    output logic [         N-1:0] grant_o,       // one-hot, or zero without requests
    output logic [IndexWidth-1:0] grant_index_o
);

  // PRIORITY MASK
  // The mask marks the requesters after the last grant, so they go first.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] candidates;

  assign masked_req = req_i & mask_q;
  assign candidates = (masked_req != '0) ? masked_req : req_i;
  assign grant_o = candidates & (~candidates + N'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (grant_o != '0) begin
      mask_q <= ~((grant_o << 1) - N'(1));
    end
  end

  // INDEX
  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_index_o = grant_index_o | IndexWidth'(i);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  GrantRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  GrantWhenRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0));

  // Waiting cycles of each requester, bounded by N - 1.
  for (genvar i = 0; i < N; i++) begin : g_fair
    int unsigned waited_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= 0;
      end else if (req_i[i] && !grant_o[i]) begin
        waited_q <= waited_q + 1;
      end else begin
        waited_q <= 0;
      end
    end

    Fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < N);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
