// Rotation of a 4-bit complex sample by a table phase, with the result in quarter units.
module nen_acq_rot
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter int unsigned SideWidth = 1  // carried alongside the sample
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  sample_t                        sample_i,
    input  logic        [             7:0] phase_i,   // top bits of the phase
    input  logic        [   SideWidth-1:0] side_i,
    output logic                           valid_o,
    output logic signed [AcqWipeWidth-1:0] re_o,
    output logic signed [AcqWipeWidth-1:0] im_o,
    output logic        [   SideWidth-1:0] side_o
);

  localparam int unsigned TrigWidth = 10;
  localparam int unsigned ProductWidth = TrigWidth + SampleRailWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;

  // TABLE
  logic signed [TrigWidth-1:0] cos_value;
  logic signed [TrigWidth-1:0] sin_value;

  nen_acq_rot_table u_table (
      .index_i(phase_i),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  logic                           valid_q  [3];
  logic        [   SideWidth-1:0] side_q   [3];
  logic signed [   TrigWidth-1:0] cos_q;
  logic signed [   TrigWidth-1:0] sin_q;
  sample_t                        sample_q;
  logic signed [ProductWidth-1:0] icos_q;
  logic signed [ProductWidth-1:0] qsin_q;
  logic signed [ProductWidth-1:0] qcos_q;
  logic signed [ProductWidth-1:0] isin_q;
  logic signed [    SumWidth-1:0] re_sum;
  logic signed [    SumWidth-1:0] im_sum;
  logic signed [AcqWipeWidth-1:0] re_q;
  logic signed [AcqWipeWidth-1:0] im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 3; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
    end
  end

  // LOOKUP, PRODUCTS, SUMS
  assign re_sum = SumWidth'(icos_q) + SumWidth'(qsin_q) + SumWidth'(32);
  assign im_sum = SumWidth'(qcos_q) - SumWidth'(isin_q) + SumWidth'(32);

  always_ff @(posedge clk_i) begin
    cos_q <= cos_value;
    sin_q <= sin_value;
    sample_q <= sample_i;
    side_q[0] <= side_i;

    icos_q <= ProductWidth'($signed(sample_q.i)) * ProductWidth'(cos_q);
    qsin_q <= ProductWidth'($signed(sample_q.q)) * ProductWidth'(sin_q);
    qcos_q <= ProductWidth'($signed(sample_q.q)) * ProductWidth'(cos_q);
    isin_q <= ProductWidth'($signed(sample_q.i)) * ProductWidth'(sin_q);
    side_q[1] <= side_q[0];

    re_q <= AcqWipeWidth'(re_sum >>> 6);
    im_q <= AcqWipeWidth'(im_sum >>> 6);
    side_q[2] <= side_q[1];
  end

  assign valid_o = valid_q[2];
  assign re_o = re_q;
  assign im_o = im_q;
  assign side_o = side_q[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  QuarterUnitsBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] |-> re_q <= 46 && re_q >= -46 && im_q <= 46 && im_q >= -46);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
