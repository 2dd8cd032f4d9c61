// Wide adder of the loop filters, split into two 32-bit stages and held until the next start.
module nen_loop_add64
  import nen_pkg::*;
#(
    localparam int unsigned Width = LoopStateWidth,
    localparam int unsigned Half  = Width / 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o     // from the second cycle after start
);

  logic start_q;
  logic [Half:0] low_q;
  logic [Half-1:0] a_high_q;
  logic [Half-1:0] b_high_q;
  logic [Half-1:0] sum_low_q;
  logic [Half-1:0] sum_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_i;
    end
  end

  // LOW HALF
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      low_q    <= {1'b0, a_i[Half-1:0]} + {1'b0, b_i[Half-1:0]};
      a_high_q <= a_i[Width-1:Half];
      b_high_q <= b_i[Width-1:Half];
    end
  end

  // HIGH HALF
  always_ff @(posedge clk_i) begin
    if (start_q) begin
      sum_low_q  <= low_q[Half-1:0];
      sum_high_q <= a_high_q + b_high_q + Half'(low_q[Half]);
    end
  end

  assign sum_o = {sum_high_q, sum_low_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  StartKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(start_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
