// Shared carrier and code loop engine for every channel, one dump issued per 16-cycle frame.
module nen_loop
  import nen_pkg::*;
  import nen_loop_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type dump_t = nen_pkg::dump_t,
    parameter type update_t = nen_pkg::loop_update_t,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             dump_valid_i,
    output logic             dump_ready_o,
    input  dump_t            dump_i,
    output logic             update_valid_o,
    output update_t          update_o,
    input  logic             commit_valid_i,
    output logic             commit_ready_o,
    input  loop_commit_t     commit_i,
    input  logic             coef_valid_i,
    output logic             coef_ready_o,
    input  loop_coef_write_t coef_i,
    output logic             stale_valid_o,
    output channel_t         stale_channel_o
);

  localparam int unsigned Words = 2 * Channels;
  localparam int unsigned WordAddrWidth = $clog2(Words);

  typedef logic [LoopWordWidth-1:0] word_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;

  function automatic word_addr_t state_addr(channel_t channel);
    return word_addr_t'({channel, 1'b0});
  endfunction

  function automatic word_addr_t coef_addr(channel_t channel);
    return word_addr_t'({channel, 1'b1});
  endfunction

  // ==========================================================================
  // FRAME AND INITIALIZATION
  // ==========================================================================

  logic [3:0] phase_q;
  logic init_q;
  word_addr_t init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (init_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == word_addr_t'(Words - 1)) begin
          init_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // INPUT NORMALIZATION AND QUEUE
  // ==========================================================================

  logic   issue;
  logic   head_valid;
  entry_t head;

  nen_loop_input #(
      .CFG   (CFG),
      .dump_t(dump_t)
  ) u_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init_q),
      .dump_valid_i(dump_valid_i),
      .dump_ready_o(dump_ready_o),
      .dump_i      (dump_i),
      .issue_i     (issue),
      .head_valid_o(head_valid),
      .head_o      (head)
  );

  // ==========================================================================
  // ISSUE AND SLOTS
  // ==========================================================================

  logic [Slots-1:0] slot_valid_q;
  slot_t slot_q[Slots];
  values_t issued_q;
  logic hazard;
  logic commit_pending_q;
  loop_commit_t commit_q;
  logic coef_pending_q;
  loop_coef_write_t coef_q;
  logic [Offsets-1:0] token;
  /* verilator lint_off UNUSEDSIGNAL */  // a word is wider than either layout
  logic [LoopWordWidth-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  loop_state_t ram_state;
  loop_coef_t ram_coef;

  assign ram_state = loop_state_t'(ram_rdata[$bits(loop_state_t)-1:0]);
  assign ram_coef  = loop_coef_t'(ram_rdata[$bits(loop_coef_t)-1:0]);

  // A dump of the same channel in the last three frames has not written its state back yet, and a
  // pending commit or coefficient write of the channel must reach the RAM before the dump reads it.
  always_comb begin
    hazard = (commit_pending_q && commit_q.channel == head.header.channel) ||
        (coef_pending_q && coef_q.channel == head.header.channel);
    for (int unsigned s = 0; s < Slots - 1; s++) begin
      if (slot_valid_q[s] && slot_q[s].channel == head.header.channel) begin
        hazard = 1'b1;
      end
    end
  end

  assign issue = !init_q && (phase_q == '0) && head_valid && !hazard;

  // A dump at offset k sits in slot (k-1)/16 and is active when the phase equals k mod 16.
  always_comb begin
    token = '0;
    for (int unsigned k = 1; k < Offsets; k++) begin
      token[k] = slot_valid_q[(k-1)/FrameCycles] && (phase_q == 4'(k % FrameCycles));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else if (phase_q == '0) begin
      slot_valid_q <= {slot_valid_q[Slots-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == '0) begin
      for (int unsigned s = 1; s < Slots; s++) begin
        slot_q[s] <= slot_q[s-1];
      end
      slot_q[0].channel    <= head.header.channel;
      slot_q[0].generation <= head.header.generation;
      slot_q[0].mode       <= head.header.mode;
      slot_q[0].dump_valid <= head.header.valid;
      slot_q[0].prompt_i   <= head.values.prompt_i;
      slot_q[0].prompt_q   <= head.values.prompt_q;
      issued_q             <= head.values;
    end
    if (token[OffEarlyData]) begin
      slot_q[0].changed <= (ram_state.mode != slot_q[0].mode);
      slot_q[0].previous <= ram_state.prompt_valid && (ram_state.mode == slot_q[0].mode) &&
          slot_q[0].dump_valid;
    end
    if (token[OffCoefData]) begin
      slot_q[0].coef <= ram_coef;
    end
  end

  // ==========================================================================
  // STATE RAM
  // ==========================================================================

  logic ram_req;
  logic ram_we;
  word_addr_t ram_addr;
  word_t ram_wdata;
  logic commit_write;
  logic coef_write;
  logic write_back;
  logic generation_ok_q;
  loop_state_t write_back_state;
  loop_state_t commit_state;

  assign commit_ready_o = !init_q && !commit_pending_q;
  assign coef_ready_o = !init_q && !coef_pending_q;
  assign commit_write = !init_q && commit_pending_q && (phase_q == 4'(PhaseCommit));
  assign coef_write = !init_q && coef_pending_q && (phase_q == 4'(PhaseCoef));
  assign write_back = token[OffWriteBack] && generation_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      coef_pending_q   <= 1'b0;
    end else begin
      if (commit_valid_i && commit_ready_o) begin
        commit_pending_q <= 1'b1;
      end else if (commit_write) begin
        commit_pending_q <= 1'b0;
      end
      if (coef_valid_i && coef_ready_o) begin
        coef_pending_q <= 1'b1;
      end else if (coef_write) begin
        coef_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i && commit_ready_o) begin
      commit_q <= commit_i;
    end
    if (coef_valid_i && coef_ready_o) begin
      coef_q <= coef_i;
    end
  end

  always_comb begin
    commit_state = '0;
    commit_state.generation = commit_q.generation;
    commit_state.mode = ModeScalar;
  end

  // Every engine access has its own frame cycle, so at most one of these is active.
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (init_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr_q;
    end else if (token[OffEarlyRead]) begin
      ram_req  = 1'b1;
      ram_addr = state_addr(slot_q[0].channel);
    end else if (token[OffCoefRead]) begin
      ram_req  = 1'b1;
      ram_addr = coef_addr(slot_q[0].channel);
    end else if (token[OffLateRead]) begin
      ram_req  = 1'b1;
      ram_addr = state_addr(slot_q[(OffLateRead-1)/FrameCycles].channel);
    end else if (token[OffCheckRead]) begin
      ram_req  = 1'b1;
      ram_addr = state_addr(slot_q[(OffCheckRead-1)/FrameCycles].channel);
    end else if (write_back) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = state_addr(slot_q[SlotDone].channel);
      ram_wdata = word_t'(write_back_state);
    end else if (commit_write) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = state_addr(commit_q.channel);
      ram_wdata = word_t'(commit_state);
    end else if (coef_write) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = coef_addr(coef_q.channel);
      ram_wdata = word_t'(coef_q.coef);
    end
  end

  nen_ram_sp #(
      .WORDS (Words),
      .data_t(word_t)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // DISCRIMINATORS AND FILTERS
  // ==========================================================================

  value_t early_prompt_i;
  value_t early_prompt_q;
  value_t ep;
  value_t ef;
  value_t ec;
  logic [CrossWidth-1:0] mul_result;
  logic signed [CarrPhaseWidth-1:0] carr_correction;
  wide_t sum_freq;
  wide_t sum_rate;
  wide_t sum_code;
  logic [StateWidth-CodeShift-1:0] code_correction;

  nen_loop_disc u_disc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .token_i         (token),
      .issued_i        (issued_q),
      .slot_i          (slot_q),
      .state_prompt_i_i(ram_state.prompt_i),
      .state_prompt_q_i(ram_state.prompt_q),
      .mul_result_i    (mul_result),
      .early_prompt_i_o(early_prompt_i),
      .early_prompt_q_o(early_prompt_q),
      .ep_o            (ep),
      .ef_o            (ef),
      .ec_o            (ec)
  );

  nen_loop_filter u_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .token_i          (token),
      .issued_i         (issued_q),
      .slot_i           (slot_q),
      .ram_state_i      (ram_state),
      .early_prompt_i_i (early_prompt_i),
      .early_prompt_q_i (early_prompt_q),
      .ep_i             (ep),
      .ef_i             (ef),
      .ec_i             (ec),
      .mul_result_o     (mul_result),
      .carr_correction_o(carr_correction),
      .carr_freq_o      (sum_freq),
      .carr_rate_o      (sum_rate),
      .code_freq_o      (sum_code),
      .code_correction_o(code_correction)
  );

  // ==========================================================================
  // WRITE-BACK AND UPDATE
  // ==========================================================================

  logic update_valid_q;
  update_t update_q;
  logic stale_valid_q;
  channel_t stale_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_ok_q <= 1'b0;
    end else if (token[OffCheckData]) begin
      generation_ok_q <= (ram_state.generation == slot_q[(OffCheckData-1)/FrameCycles].generation);
    end
  end

  always_comb begin
    write_back_state = '{
        generation: slot_q[SlotDone].generation,
        mode: slot_q[SlotDone].mode,
        prompt_valid: slot_q[SlotDone].dump_valid,
        prompt_i: slot_q[SlotDone].prompt_i,
        prompt_q: slot_q[SlotDone].prompt_q,
        carr_freq: is_vector(slot_q[SlotDone].mode) ? '0 : sum_freq,
        carr_rate: is_vector(slot_q[SlotDone].mode) ? '0 : sum_rate,
        code_freq: (slot_q[SlotDone].mode == ModeScalar) ? sum_code : '0
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      stale_valid_q  <= 1'b0;
    end else begin
      update_valid_q <= write_back && !is_vector(slot_q[SlotDone].mode);
      stale_valid_q  <= token[OffWriteBack] && !generation_ok_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token[OffWriteBack]) begin
      update_q.channel <= slot_q[SlotDone].channel;
      update_q.generation <= slot_q[SlotDone].generation;
      update_q.carr_correction <= carr_correction;
      update_q.code_correction <= (slot_q[SlotDone].mode == ModeScalar) ? code_correction : '0;
      stale_channel_q <= slot_q[SlotDone].channel;
    end
  end

  assign update_valid_o = update_valid_q;
  assign update_o = update_q;
  assign stale_valid_o = stale_valid_q;
  assign stale_channel_o = stale_channel_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [7:0] ram_users;

  assign ram_users = {
    token[OffEarlyRead],
    token[OffEarlyRead+1],
    token[OffLateRead],
    token[OffCheckRead],
    write_back,
    commit_write,
    coef_write,
    init_q
  };

  RamOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_users));

  IssueOnFrameStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> phase_q == '0 && head_valid);

  SlotsDistinct01 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[0] && slot_valid_q[1] |-> slot_q[0].channel != slot_q[1].channel);

  SlotsDistinct02 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[0] && slot_valid_q[2] |-> slot_q[0].channel != slot_q[2].channel);

  SlotsDistinct12 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[1] && slot_valid_q[2] |-> slot_q[1].channel != slot_q[2].channel);

  OneOutcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(update_valid_q && stale_valid_q));

  UpdateAfterWriteBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_back && !is_vector(
      slot_q[SlotDone].mode
  ) |=> update_valid_o);

  CommitHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i && !commit_ready_o && !init_q |=> commit_valid_i && $stable(
      commit_i
  ));

  CoefHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_valid_i && !coef_ready_o && !init_q |=> coef_valid_i && $stable(
      coef_i
  ));

  CommitWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_pending_q && !init_q |-> ##[0:15] commit_write);

  CoefWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_pending_q && !init_q |-> ##[0:15] coef_write);

  InputsKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dump_valid_i, commit_valid_i, coef_valid_i}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
