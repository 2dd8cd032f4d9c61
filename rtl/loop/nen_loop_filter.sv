// Loop engine gain products and second- and third-order carrier and code filters.
module nen_loop_filter
  import nen_pkg::*;
  import nen_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [Offsets-1:0] token_i,  // frame offsets active now
    /* verilator lint_off UNUSEDSIGNAL */  // a few fields of the taps, slots and state are read here
    input values_t issued_i,  // taps of the dump issued last
    input slot_t slot_i[Slots],
    input loop_state_t ram_state_i,  // state RAM read data
    /* verilator lint_on UNUSEDSIGNAL */
    input value_t early_prompt_i_i,  // previous prompt
    input value_t early_prompt_q_i,
    input value_t ep_i,  // discriminators
    input value_t ef_i,
    input value_t ec_i,
    output logic [CrossWidth-1:0] mul_result_o,
    output logic signed [CarrPhaseWidth-1:0] carr_correction_o,
    output wide_t carr_freq_o,  // new filter state
    output wide_t carr_rate_o,
    output wide_t code_freq_o,
    output logic [StateWidth-CodeShift-1:0] code_correction_o
);

  wide_t mul_result;
  logic signed [16:0] mul_a;
  logic signed [LoopMantWidth-1:0] mul_b;
  logic [LoopShiftWidth:0] mul_shift;
  logic mul_active;
  logic signed [CarrPhaseWidth-1:0] carr_correction;
  /* verilator lint_off UNUSEDSIGNAL */  // the correction drops the fraction below 2^-32
  wide_t carr_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carr_correction = carr_full[StateWidth-1-:CarrPhaseWidth];

  always_comb begin
    mul_active = 1'b1;
    mul_a = 17'(early_prompt_i_i);
    mul_b = issued_i.prompt_q;
    mul_shift = RawShift;
    if (token_i[OffCross0]) begin
      mul_a = 17'(early_prompt_i_i);
      mul_b = issued_i.prompt_q;
    end else if (token_i[OffCross0+1]) begin
      mul_a = 17'(early_prompt_q_i);
      mul_b = issued_i.prompt_i;
    end else if (token_i[OffCross0+2]) begin
      mul_a = 17'(early_prompt_i_i);
      mul_b = issued_i.prompt_i;
    end else if (token_i[OffCross0+3]) begin
      mul_a = 17'(early_prompt_q_i);
      mul_b = issued_i.prompt_q;
    end else if (token_i[OffMulPll]) begin
      mul_a = 17'(ep_i);
      mul_b = slot_i[SlotPll].coef.pll_prop.mant;
      mul_shift = {1'b0, slot_i[SlotPll].coef.pll_prop.shift};
    end else if (token_i[OffMulPll+1]) begin
      mul_a = 17'(ep_i);
      mul_b = slot_i[SlotPll].coef.pll_vel.mant;
      mul_shift = {1'b0, slot_i[SlotPll].coef.pll_vel.shift};
    end else if (token_i[OffMulPll+2]) begin
      mul_a = 17'(ep_i);
      mul_b = slot_i[SlotPll].coef.pll_acc.mant;
      mul_shift = {1'b0, slot_i[SlotPll].coef.pll_acc.shift};
    end else if (token_i[OffMulFll]) begin
      mul_a = 17'(ef_i);
      mul_b = slot_i[SlotFllVel].coef.fll_vel.mant;
      mul_shift = {1'b0, slot_i[SlotFllVel].coef.fll_vel.shift};
    end else if (token_i[OffMulFll+1]) begin
      mul_a = 17'(ef_i);
      mul_b = slot_i[SlotCode].coef.fll_acc.mant;
      mul_shift = {1'b0, slot_i[SlotCode].coef.fll_acc.shift};
    end else if (token_i[OffMulDllProp]) begin
      mul_a = 17'(ec_i);
      mul_b = slot_i[SlotCode].coef.dll_prop.mant;
      mul_shift = {1'b0, slot_i[SlotCode].coef.dll_prop.shift};
    end else if (token_i[OffMulAidHigh]) begin
      // carrier correction times the aid, high half weighted by 2^16
      mul_a = 17'($signed(carr_correction[CarrPhaseWidth-1:16]));
      mul_b = slot_i[SlotCode].coef.code_aid.mant;
      mul_shift = {1'b0, slot_i[SlotCode].coef.code_aid.shift} + 7'd16;
    end else if (token_i[OffMulAidLow]) begin
      mul_a = {1'b0, carr_correction[15:0]};
      mul_b = slot_i[SlotCode].coef.code_aid.mant;
      mul_shift = {1'b0, slot_i[SlotCode].coef.code_aid.shift};
    end else if (token_i[OffMulDllVel]) begin
      mul_a = 17'(ec_i);
      mul_b = slot_i[SlotCode].coef.dll_vel.mant;
      mul_shift = {1'b0, slot_i[SlotCode].coef.dll_vel.shift};
    end else begin
      mul_active = 1'b0;
    end
  end

  nen_loop_mul u_mul (
      .clk_i   (clk_i),
      .a_i     (mul_a),
      .b_i     (mul_b),
      .shift_i (mul_shift),
      .result_o(mul_result)
  );

  // ==========================================================================
  // FILTERS
  // ==========================================================================

  wide_t   term_pll_prop_q;
  wide_t   term_pll_vel_q;
  wide_t   term_pll_acc_q;
  wide_t   term_dll_prop_q;
  wide_t   term_aid_low_q;
  filter_t filter_q;
  wide_t   sum_u2;
  wide_t   sum_u3;
  wide_t   sum_v;
  wide_t   sum_x;
  wide_t   sum_rate;
  wide_t   sum_y;
  wide_t   sum_freq;
  wide_t   sum_z1;
  wide_t   sum_z2;
  wide_t   sum_code;
  /* verilator lint_off UNUSEDSIGNAL */  // the correction drops the fraction below 2^-48
  wide_t   sum_k;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (token_i[OffMulPll+MulLatency]) begin
      term_pll_prop_q <= mul_result;
    end
    if (token_i[OffMulPll+MulLatency+1]) begin
      term_pll_vel_q <= mul_result;
    end
    if (token_i[OffMulPll+MulLatency+2]) begin
      term_pll_acc_q <= mul_result;
    end
    if (token_i[OffMulDllProp+MulLatency]) begin
      term_dll_prop_q <= mul_result;
    end
    if (token_i[OffMulAidLow+MulLatency]) begin
      term_aid_low_q <= mul_result;
    end
    if (token_i[OffLateData]) begin
      filter_q <= slot_i[(OffLateData-1)/FrameCycles].changed ? '0 : '{
          carr_freq: ram_state_i.carr_freq,
          carr_rate: ram_state_i.carr_rate,
          code_freq: ram_state_i.code_freq
      };
    end
  end

  // CARRIER
  nen_loop_add64 u_sum_u2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumU2]),
      .a_i    (term_pll_vel_q),
      .b_i    (mul_result),
      .sum_o  (sum_u2)
  );

  nen_loop_add64 u_sum_u3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumU3]),
      .a_i    (term_pll_acc_q),
      .b_i    (mul_result),
      .sum_o  (sum_u3)
  );

  nen_loop_add64 u_sum_v (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumV]),
      .a_i    (filter_q.carr_freq),
      .b_i    (sum_u2),
      .sum_o  (sum_v)
  );

  nen_loop_add64 u_sum_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumV]),
      .a_i    (sum_u2),
      .b_i    (term_pll_prop_q),
      .sum_o  (sum_x)
  );

  nen_loop_add64 u_sum_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumRate]),
      .a_i    (filter_q.carr_rate),
      .b_i    (sum_u3),
      .sum_o  (sum_rate)
  );

  nen_loop_add64 u_sum_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumY]),
      .a_i    (filter_q.carr_freq),
      .b_i    (sum_x),
      .sum_o  (sum_y)
  );

  nen_loop_add64 u_sum_freq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumFreq]),
      .a_i    (sum_v),
      .b_i    (sum_rate),
      .sum_o  (sum_freq)
  );

  nen_loop_add64 u_sum_carr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumCarr]),
      .a_i    (sum_y),
      .b_i    (sum_rate),
      .sum_o  (carr_full)
  );

  // CODE
  nen_loop_add64 u_sum_z1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumZ1]),
      .a_i    (term_dll_prop_q),
      .b_i    (mul_result),
      .sum_o  (sum_z1)
  );

  nen_loop_add64 u_sum_z2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumZ2]),
      .a_i    (sum_z1),
      .b_i    (term_aid_low_q),
      .sum_o  (sum_z2)
  );

  nen_loop_add64 u_sum_code (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumCode]),
      .a_i    (filter_q.code_freq),
      .b_i    (mul_result),
      .sum_o  (sum_code)
  );

  nen_loop_add64 u_sum_k (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token_i[OffSumK]),
      .a_i    (sum_z2),
      .b_i    (sum_code),
      .sum_o  (sum_k)
  );

  assign mul_result_o = mul_result[CrossWidth-1:0];
  assign carr_correction_o = carr_correction;
  assign carr_freq_o = sum_freq;
  assign carr_rate_o = sum_rate;
  assign code_freq_o = sum_code;
  assign code_correction_o = sum_k[StateWidth-1:CodeShift];

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [12:0] mul_users;

  assign mul_users = {
    token_i[OffCross0],
    token_i[OffCross0+1],
    token_i[OffCross0+2],
    token_i[OffCross0+3],
    token_i[OffMulPll],
    token_i[OffMulPll+1],
    token_i[OffMulPll+2],
    token_i[OffMulFll],
    token_i[OffMulFll+1],
    token_i[OffMulDllProp],
    token_i[OffMulAidHigh],
    token_i[OffMulAidLow],
    token_i[OffMulDllVel]
  };

  MulOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      mul_users
  ) && (mul_active == |mul_users));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
