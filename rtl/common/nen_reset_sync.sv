// Reset synchronizer with asynchronous assertion and deassertion on the second clock edge.
module nen_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;  // first stage, may go metastable
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertion samples the reset, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  // A reset seen at one edge keeps the output low for the next two.
  HeldTwoEdges :
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no [* 2]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
