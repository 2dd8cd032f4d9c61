// Block position seen by one element of the acquisition FFT pipeline.
module nen_acq_fft_slot #(
    parameter int unsigned SlotWidth = 13
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 step_i,     // the pipeline steps
    input  logic                 running_i,  // a block stream is inside
    input  logic [SlotWidth-1:0] reload_i,   // position at the step that starts a stream
    output logic [SlotWidth-1:0] slot_o
);

  logic [SlotWidth-1:0] slot_q;
  logic [SlotWidth-1:0] base;

  // Between streams the counter waits at the position of the next stream's first step.
  assign base   = running_i ? slot_q : reload_i;
  assign slot_o = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= base + SlotWidth'(step_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({step_i, running_i}));
`endif

endmodule
