// Register slice with valid and ready, full throughput and registered outputs on both sides.
module nen_slice #(
    parameter type data_t = logic [31:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  out_valid_q;
  data_t out_data_q;
  logic  skid_valid_q;
  data_t skid_data_q;
  logic  out_free;

  // The skid entry takes the item that arrives while the output waits, so the input ready is a
  // register and never depends on the output ready of the same cycle.
  assign out_free    = out_ready_i || !out_valid_q;
  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && !skid_valid_q) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_free && skid_valid_q) begin
      out_data_q <= skid_data_q;
    end else if (out_free && in_valid_i) begin
      out_data_q <= in_data_i;
    end
    if (!out_free && in_valid_i && !skid_valid_q) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  SkidOnlyWhileFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
