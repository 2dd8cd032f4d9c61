// Fully unrolled vectoring CORDIC of the loop engine, circular or linear, one operation per cycle.
module nen_loop_cordic
  import nen_pkg::*;
#(
    localparam int unsigned Width      = 24,  // x and y, 5 fraction bits
    localparam int unsigned AngleWidth = 24,  // 2^-24 cycle, or 2^-22 in linear mode
    localparam int unsigned Iterations = 16,
    localparam int unsigned OutWidth   = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  loop_cordic_op_e                op_i,
    input  logic signed     [   Width-1:0] x_i,
    input  logic signed     [   Width-1:0] y_i,
    output logic                           valid_o,  // 18 cycles after valid_i
    output logic signed     [   Width-1:0] x_o,
    output logic signed     [OutWidth-1:0] z_o
);

  localparam int unsigned Stages = Iterations + 1;
  localparam logic signed [AngleWidth-1:0] QuarterCycle = AngleWidth'(1) <<< (AngleWidth - 2);

  // round(2^24 atan(2^-i) / (2 pi))
  localparam logic signed [AngleWidth-1:0] AtanTable[Iterations] = '{
      24'sd2097152,
      24'sd1238021,
      24'sd654136,
      24'sd332050,
      24'sd166669,
      24'sd83416,
      24'sd41718,
      24'sd20860,
      24'sd10430,
      24'sd5215,
      24'sd2608,
      24'sd1304,
      24'sd652,
      24'sd326,
      24'sd163,
      24'sd81
  };

  logic                         valid_q [Stages];
  logic                         linear_q[Stages];
  logic signed [     Width-1:0] x_q     [Stages];
  logic signed [     Width-1:0] y_q     [Stages];
  logic signed [AngleWidth-1:0] z_q     [Stages];

  // PRE-ROTATION
  logic signed [     Width-1:0] x_start;
  logic signed [     Width-1:0] y_start;
  logic signed [AngleWidth-1:0] z_start;

  always_comb begin
    x_start = x_i;
    y_start = y_i;
    z_start = '0;
    if (op_i != CordicLinear && x_i < 0) begin
      if (op_i == CordicTwoQuadrant) begin
        x_start = -x_i;
        y_start = -y_i;
      end else if (y_i >= 0) begin
        x_start = y_i;
        y_start = -x_i;
        z_start = QuarterCycle;
      end else begin
        x_start = -y_i;
        y_start = x_i;
        z_start = -QuarterCycle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0]  <= 1'b0;
      linear_q[0] <= 1'b0;
    end else begin
      valid_q[0]  <= valid_i;
      linear_q[0] <= (op_i == CordicLinear);
    end
  end

  always_ff @(posedge clk_i) begin
    x_q[0] <= x_start;
    y_q[0] <= y_start;
    z_q[0] <= z_start;
  end

  // ITERATIONS
  for (genvar i = 0; i < Iterations; i++) begin : g_iteration
    localparam logic signed [AngleWidth-1:0] LinearStep = AngleWidth'(1) <<< (22 - i);

    logic up;
    logic signed [Width-1:0] x_shift;
    logic signed [Width-1:0] y_shift;
    logic signed [AngleWidth-1:0] step;

    assign up = !y_q[i][Width-1];
    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;
    assign step = linear_q[i] ? LinearStep : AtanTable[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1]  <= 1'b0;
        linear_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1]  <= valid_q[i];
        linear_q[i+1] <= linear_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (linear_q[i]) begin
        x_q[i+1] <= x_q[i];
      end else if (up) begin
        x_q[i+1] <= x_q[i] + y_shift;
      end else begin
        x_q[i+1] <= x_q[i] - y_shift;
      end
      y_q[i+1] <= up ? y_q[i] - x_shift : y_q[i] + x_shift;
      z_q[i+1] <= up ? z_q[i] + step : z_q[i] - step;
    end
  end

  // ROUNDING
  /* verilator lint_off UNUSEDSIGNAL */  // the output keeps 16 bits of the wrapping angle
  logic signed [AngleWidth-1:0] z_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign z_rounded = (z_q[Iterations] + AngleWidth'(128)) >>> 8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q[Iterations];
    end
  end

  always_ff @(posedge clk_i) begin
    x_o <= x_q[Iterations];
    z_o <= z_rounded[OutWidth-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OpKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      op_i
  ) && op_i != loop_cordic_op_e'(2'd3));

  LinearDivisorPositive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && op_i == CordicLinear |-> x_i >= 0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
