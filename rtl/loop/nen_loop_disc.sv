// Loop engine discriminators: Costas, FLL cross and dot, and normalized early minus late on one CORDIC.
module nen_loop_disc
  import nen_pkg::*;
  import nen_loop_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic    [   Offsets-1:0] token_i,                  // frame offsets active in this cycle
    input  values_t                  issued_i,                 // taps of the dump issued last
    /* verilator lint_off UNUSEDSIGNAL */  // a few fields of the slots are read here
    input  slot_t                    slot_i          [Slots],
    /* verilator lint_on UNUSEDSIGNAL */
    input  value_t                   state_prompt_i_i,         // state RAM read data
    input  value_t                   state_prompt_q_i,
    input  logic    [CrossWidth-1:0] mul_result_i,             // cross and dot products
    output value_t                   early_prompt_i_o,         // previous prompt from the state
    output value_t                   early_prompt_q_o,
    output value_t                   ep_o,                     // Costas
    output value_t                   ef_o,                     // FLL
    output value_t                   ec_o                      // early minus late
);

  value_t early_prompt_i_q;
  value_t early_prompt_q_q;
  logic cordic_valid;
  loop_cordic_op_e cordic_op;
  logic signed [CordicWidth-1:0] cordic_x;
  logic signed [CordicWidth-1:0] cordic_y;
  logic cordic_valid_out;
  logic signed [CordicWidth-1:0] cordic_x_out;
  value_t cordic_z_out;
  logic signed [CordicWidth-1:0] magnitude_early_q;
  logic signed [CordicWidth-1:0] magnitude_sum_q;
  logic signed [CordicWidth-1:0] magnitude_diff_q;
  logic [1:0][CrossWidth-1:0] fll_pair;
  logic [1:0][ValueWidth-1:0] fll_norm;
  logic signed [CrossWidth-1:0] cross_q;
  logic signed [CrossWidth-1:0] dot_q;
  logic signed [CrossWidth-1:0] product_q;
  value_t ep_q;
  value_t ef_q;
  value_t ec_q;

  always_ff @(posedge clk_i) begin
    if (token_i[OffEarlyData]) begin
      early_prompt_i_q <= state_prompt_i_i;
      early_prompt_q_q <= state_prompt_q_i;
    end
  end

  // CORDIC OPERATIONS
  always_comb begin
    cordic_valid = 1'b1;
    cordic_op = CordicTwoQuadrant;
    cordic_x = to_cordic(issued_i.prompt_i);
    cordic_y = to_cordic(issued_i.prompt_q);
    if (token_i[OffCordicEarly]) begin
      cordic_x = to_cordic(issued_i.early_i);
      cordic_y = to_cordic(issued_i.early_q);
    end else if (token_i[OffCordicLate]) begin
      cordic_x = to_cordic(issued_i.late_i);
      cordic_y = to_cordic(issued_i.late_q);
    end else if (token_i[OffCordicPrompt]) begin
      cordic_x = to_cordic(issued_i.prompt_i);
      cordic_y = to_cordic(issued_i.prompt_q);
    end else if (token_i[OffCordicFll]) begin
      cordic_op = slot_i[0].coef.fll_four_quadrant ? CordicFourQuadrant : CordicTwoQuadrant;
      cordic_x  = to_cordic(fll_norm[1]);
      cordic_y  = to_cordic(fll_norm[0]);
    end else if (token_i[OffCordicLinear]) begin
      cordic_op = CordicLinear;
      cordic_x  = magnitude_sum_q;
      cordic_y  = magnitude_diff_q;
    end else begin
      cordic_valid = 1'b0;
    end
  end

  nen_loop_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid),
      .op_i   (cordic_op),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .valid_o(cordic_valid_out),
      .x_o    (cordic_x_out),
      .z_o    (cordic_z_out)
  );

  // CROSS AND DOT
  always_ff @(posedge clk_i) begin
    if (token_i[OffCross0+MulLatency] || token_i[OffCross0+MulLatency+2]) begin
      product_q <= mul_result_i[CrossWidth-1:0];
    end
    if (token_i[OffCross0+MulLatency+1]) begin
      cross_q <= product_q - $signed(mul_result_i[CrossWidth-1:0]);
    end
    if (token_i[OffCross0+MulLatency+3]) begin
      dot_q <= product_q + $signed(mul_result_i[CrossWidth-1:0]);
    end
  end

  assign fll_pair = {dot_q, cross_q};

  // Free running, so the scaled pair is read exactly three cycles after cross and dot are offered.
  nen_loop_norm #(
      .VALUES(2),
      .WIDTH (CrossWidth)
  ) u_norm_fll (
      .clk_i  (clk_i),
      .value_i(fll_pair),
      .value_o(fll_norm)
  );

  // RESULTS
  always_ff @(posedge clk_i) begin
    if (token_i[OffMagEarly]) begin
      magnitude_early_q <= cordic_x_out;
    end
    if (token_i[OffMagLate]) begin
      magnitude_sum_q  <= magnitude_early_q + cordic_x_out;
      magnitude_diff_q <= magnitude_early_q - cordic_x_out;
    end
    if (token_i[OffEp]) begin
      ep_q <= slot_i[(OffEp-1)/FrameCycles].dump_valid ? cordic_z_out : '0;
    end
    if (token_i[OffEf]) begin
      ef_q <= slot_i[(OffEf-1)/FrameCycles].previous ? cordic_z_out : '0;
    end
    if (token_i[OffEc]) begin
      ec_q <= (slot_i[(OffEc-1)/FrameCycles].dump_valid && cordic_x_out != '0) ? cordic_z_out : '0;
    end
  end

  assign early_prompt_i_o = early_prompt_i_q;
  assign early_prompt_q_o = early_prompt_q_q;
  assign ep_o = ep_q;
  assign ef_o = ef_q;
  assign ec_o = ec_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [4:0] cordic_users;

  assign cordic_users = {
    token_i[OffCordicEarly],
    token_i[OffCordicLate],
    token_i[OffCordicPrompt],
    token_i[OffCordicFll],
    token_i[OffCordicLinear]
  };

  CordicOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cordic_users));

  CordicResultOnTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cordic_valid |-> ##(CordicLatency) cordic_valid_out);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
