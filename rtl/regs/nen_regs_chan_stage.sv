// Staging registers of the channel configuration and the loop coefficients, copied by their commits.
module nen_regs_chan_stage
  import nen_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [ADDR_WIDTH-1:0] addr_i,
    input  logic                        write_i,      // legal write to a staging register
    input  logic       [          31:0] wdata_i,
    output logic       [          31:0] rdata_o,
    output logic                        hit_o,        // addr_i is a staging register
    output chan_cfg_t                   stage_o,
    output loop_coef_t                  coef_stage_o
);

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [31:0] word_t;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  // channel staging
  localparam addr_t RegChCode = 16'h0200;
  localparam addr_t RegChG1Taps = 16'h0204;
  localparam addr_t RegChG1Init = 16'h0208;
  localparam addr_t RegChG2Taps = 16'h020C;
  localparam addr_t RegChG2Init = 16'h0210;
  localparam addr_t RegChCodeBase = 16'h0214;
  localparam addr_t RegChSecondary = 16'h0218;
  localparam addr_t RegChTap01 = 16'h021C;
  localparam addr_t RegChTap23 = 16'h0220;
  localparam addr_t RegChTap45 = 16'h0224;
  localparam addr_t RegChMode = 16'h0228;
  localparam addr_t RegChFirstDump = 16'h022C;
  localparam addr_t RegChCarrStep = 16'h0230;
  localparam addr_t RegChCarrPhase = 16'h0234;
  localparam addr_t RegChCodeStepLo = 16'h0238;
  localparam addr_t RegChCodeStepHi = 16'h023C;
  localparam addr_t RegChCodeFracLo = 16'h0240;
  localparam addr_t RegChCodeFracHi = 16'h0244;
  localparam addr_t RegChCodeChip = 16'h0248;
  localparam addr_t RegChStartLo = 16'h024C;
  localparam addr_t RegChStartHi = 16'h0250;
  localparam addr_t RegChGenG1 = 16'h0254;
  localparam addr_t RegChGenG2 = 16'h0258;
  localparam addr_t RegChGenChip = 16'h025C;

  // loop coefficient staging
  localparam addr_t RegLoopFlags = 16'h0280;
  localparam addr_t RegLoopPllProp = 16'h0284;
  localparam addr_t RegLoopPllVel = 16'h0288;
  localparam addr_t RegLoopPllAcc = 16'h028C;
  localparam addr_t RegLoopFllVel = 16'h0290;
  localparam addr_t RegLoopFllAcc = 16'h0294;
  localparam addr_t RegLoopDllProp = 16'h0298;
  localparam addr_t RegLoopDllVel = 16'h029C;
  localparam addr_t RegLoopCodeAid = 16'h02A0;

  function automatic word_t gain_word(loop_gain_t gain);
    return word_t'({gain.shift, gain.mant});
  endfunction

  function automatic loop_gain_t word_gain(logic [LoopShiftWidth+LoopMantWidth-1:0] value);
    loop_gain_t gain;
    gain.mant  = value[LoopMantWidth-1:0];
    gain.shift = value[LoopMantWidth+:LoopShiftWidth];
    return gain;
  endfunction

  function automatic logic [15:0] tap_half(tap_offset_t offset);
    return {6'b0, offset};
  endfunction

  chan_cfg_t  stage_q;
  loop_coef_t coef_stage_q;

  // ==========================================================================
  // READ DECODE
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    unique case (addr_i)
      RegChCode: rdata_o = {stage_q.code.length, 15'b0, stage_q.code.source};
      RegChG1Taps: rdata_o = {2'b0, stage_q.code.g1_output, 2'b0, stage_q.code.g1_feedback};
      RegChG1Init: rdata_o = {stage_q.code.g1_restart, 2'b0, stage_q.code.g1_init};
      RegChG2Taps: rdata_o = {2'b0, stage_q.code.g2_output, 2'b0, stage_q.code.g2_feedback};
      RegChG2Init: rdata_o = {stage_q.code.g2_restart, 2'b0, stage_q.code.g2_init};
      RegChCodeBase: rdata_o = {4'b0, stage_q.code.secondary_base, 4'b0, stage_q.code.memory_base};
      RegChSecondary: rdata_o = {stage_q.code.subcarrier, stage_q.code.secondary_length};
      RegChTap01: rdata_o = {tap_half(stage_q.tap_offset[1]), tap_half(stage_q.tap_offset[0])};
      RegChTap23: rdata_o = {tap_half(stage_q.tap_offset[3]), tap_half(stage_q.tap_offset[2])};
      RegChTap45: rdata_o = {tap_half(stage_q.tap_offset[5]), tap_half(stage_q.tap_offset[4])};
      RegChMode: rdata_o = word_t'({stage_q.int_periods, 6'b0, stage_q.mode});
      RegChFirstDump: rdata_o = stage_q.first_dump_epoch;
      RegChCarrStep: rdata_o = stage_q.carr_step;
      RegChCarrPhase: rdata_o = stage_q.carr_phase;
      RegChCodeStepLo: rdata_o = stage_q.code_step[31:0];
      RegChCodeStepHi: rdata_o = word_t'(stage_q.code_step[CodeFracWidth-1:32]);
      RegChCodeFracLo: rdata_o = stage_q.code_frac[31:0];
      RegChCodeFracHi: rdata_o = word_t'(stage_q.code_frac[CodeFracWidth-1:32]);
      RegChCodeChip: rdata_o = {stage_q.secondary_index, stage_q.code_chip};
      RegChStartLo: rdata_o = stage_q.start_block[31:0];
      RegChStartHi: rdata_o = word_t'(stage_q.start_block[BlockNumWidth-1:32]);
      RegChGenG1: rdata_o = {stage_q.code_state.g1_count, 2'b0, stage_q.code_state.g1_state};
      RegChGenG2: rdata_o = {stage_q.code_state.g2_count, 2'b0, stage_q.code_state.g2_state};
      RegChGenChip: rdata_o = {stage_q.code_state.secondary_index, stage_q.code_state.chip};
      RegLoopFlags: rdata_o = word_t'(coef_stage_q.fll_four_quadrant);
      RegLoopPllProp: rdata_o = gain_word(coef_stage_q.pll_prop);
      RegLoopPllVel: rdata_o = gain_word(coef_stage_q.pll_vel);
      RegLoopPllAcc: rdata_o = gain_word(coef_stage_q.pll_acc);
      RegLoopFllVel: rdata_o = gain_word(coef_stage_q.fll_vel);
      RegLoopFllAcc: rdata_o = gain_word(coef_stage_q.fll_acc);
      RegLoopDllProp: rdata_o = gain_word(coef_stage_q.dll_prop);
      RegLoopDllVel: rdata_o = gain_word(coef_stage_q.dll_vel);
      RegLoopCodeAid: rdata_o = gain_word(coef_stage_q.code_aid);
      default: hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // WRITES
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      stage_q.code <= CodeCfgGpsCa;
      coef_stage_q <= '0;
    end else if (write_i) begin
      unique case (addr_i)
        RegChCode: begin
          stage_q.code.source <= code_source_e'(wdata_i[0]);
          stage_q.code.length <= wdata_i[31:16];
        end
        RegChG1Taps: begin
          stage_q.code.g1_feedback <= wdata_i[LfsrWidth-1:0];
          stage_q.code.g1_output   <= wdata_i[16+:LfsrWidth];
        end
        RegChG1Init: begin
          stage_q.code.g1_init    <= wdata_i[LfsrWidth-1:0];
          stage_q.code.g1_restart <= wdata_i[31:16];
        end
        RegChG2Taps: begin
          stage_q.code.g2_feedback <= wdata_i[LfsrWidth-1:0];
          stage_q.code.g2_output   <= wdata_i[16+:LfsrWidth];
        end
        RegChG2Init: begin
          stage_q.code.g2_init    <= wdata_i[LfsrWidth-1:0];
          stage_q.code.g2_restart <= wdata_i[31:16];
        end
        RegChCodeBase: begin
          stage_q.code.memory_base    <= wdata_i[CodeRamAddrWidth-1:0];
          stage_q.code.secondary_base <= wdata_i[16+:CodeRamAddrWidth];
        end
        RegChSecondary: begin
          stage_q.code.secondary_length <= wdata_i[15:0];
          stage_q.code.subcarrier       <= wdata_i[31:16];
        end
        RegChTap01: begin
          stage_q.tap_offset[0] <= wdata_i[TapOffsetWidth-1:0];
          stage_q.tap_offset[1] <= wdata_i[16+:TapOffsetWidth];
        end
        RegChTap23: begin
          stage_q.tap_offset[2] <= wdata_i[TapOffsetWidth-1:0];
          stage_q.tap_offset[3] <= wdata_i[16+:TapOffsetWidth];
        end
        RegChTap45: begin
          stage_q.tap_offset[4] <= wdata_i[TapOffsetWidth-1:0];
          stage_q.tap_offset[5] <= wdata_i[16+:TapOffsetWidth];
        end
        RegChMode: begin
          stage_q.mode        <= chan_mode_e'(wdata_i[1:0]);
          stage_q.int_periods <= wdata_i[8+:IntPeriodsWidth];
        end
        RegChFirstDump: stage_q.first_dump_epoch <= wdata_i;
        RegChCarrStep: stage_q.carr_step <= wdata_i;
        RegChCarrPhase: stage_q.carr_phase <= wdata_i;
        RegChCodeStepLo: stage_q.code_step[31:0] <= wdata_i;
        RegChCodeStepHi: stage_q.code_step[CodeFracWidth-1:32] <= wdata_i[CodeFracWidth-33:0];
        RegChCodeFracLo: stage_q.code_frac[31:0] <= wdata_i;
        RegChCodeFracHi: stage_q.code_frac[CodeFracWidth-1:32] <= wdata_i[CodeFracWidth-33:0];
        RegChCodeChip: begin
          stage_q.code_chip       <= wdata_i[15:0];
          stage_q.secondary_index <= wdata_i[31:16];
        end
        RegChStartLo: stage_q.start_block[31:0] <= wdata_i;
        RegChStartHi: stage_q.start_block[BlockNumWidth-1:32] <= wdata_i[BlockNumWidth-33:0];
        RegChGenG1: begin
          stage_q.code_state.g1_state <= wdata_i[LfsrWidth-1:0];
          stage_q.code_state.g1_count <= wdata_i[31:16];
        end
        RegChGenG2: begin
          stage_q.code_state.g2_state <= wdata_i[LfsrWidth-1:0];
          stage_q.code_state.g2_count <= wdata_i[31:16];
        end
        RegChGenChip: begin
          stage_q.code_state.chip            <= wdata_i[15:0];
          stage_q.code_state.secondary_index <= wdata_i[31:16];
        end
        RegLoopFlags: coef_stage_q.fll_four_quadrant <= wdata_i[0];
        RegLoopPllProp:
        coef_stage_q.pll_prop <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopPllVel: coef_stage_q.pll_vel <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopPllAcc: coef_stage_q.pll_acc <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopFllVel: coef_stage_q.fll_vel <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopFllAcc: coef_stage_q.fll_acc <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopDllProp:
        coef_stage_q.dll_prop <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopDllVel: coef_stage_q.dll_vel <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        RegLoopCodeAid:
        coef_stage_q.code_aid <= word_gain(wdata_i[LoopShiftWidth+LoopMantWidth-1:0]);
        default: ;
      endcase
    end
  end

  assign stage_o      = stage_q;
  assign coef_stage_o = coef_stage_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  WriteHits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> hit_o);
`endif

endmodule
