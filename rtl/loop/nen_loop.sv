// Shared carrier and code loop engine for every channel, one dump issued per 16-cycle frame.
module nen_loop
  import nen_pkg::*;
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
  localparam int unsigned OccupancyWidth = $clog2(Channels + 1);
  localparam int unsigned FrameCycles = 16;
  localparam int unsigned Slots = 4;  // frames a dump spends in flight
  localparam int unsigned Offsets = Slots * FrameCycles;
  localparam int unsigned CordicWidth = 24;
  localparam int unsigned CordicFraction = 5;
  localparam int unsigned ValueWidth = 16;
  localparam int unsigned CrossWidth = 33;
  localparam int unsigned StateWidth = LoopStateWidth;
  localparam int unsigned CodeShift = StateWidth - CodeFracWidth;
  localparam logic [LoopShiftWidth:0] RawShift = 7'd16;  // product taken as it is

  // OFFSETS FROM ISSUE
  localparam int unsigned OffEarlyRead = 1;
  localparam int unsigned OffEarlyData = 2;
  localparam int unsigned OffCoefRead = 2;
  localparam int unsigned OffCoefData = 3;
  localparam int unsigned OffCordicEarly = 1;
  localparam int unsigned OffCordicLate = 2;
  localparam int unsigned OffCordicPrompt = 3;
  localparam int unsigned OffCross0 = 3;  // four products for cross and dot
  localparam int unsigned OffCordicFll = 13;
  localparam int unsigned CordicLatency = 18;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned AddLatency = 2;
  localparam int unsigned OffCordicLinear = OffCordicLate + CordicLatency + 1;
  localparam int unsigned OffMulPll = 23;
  localparam int unsigned OffMulFll = 32;
  localparam int unsigned OffLateRead = 35;
  localparam int unsigned OffMulDllProp = 42;
  localparam int unsigned OffMulAidHigh = 43;
  localparam int unsigned OffMulAidLow = 44;
  localparam int unsigned OffMulDllVel = 45;
  localparam int unsigned OffCheckRead = 52;
  localparam int unsigned OffWriteBack = 54;
  localparam int unsigned PhaseCommit = 8;
  localparam int unsigned PhaseCoef = 10;

  // derived offsets
  localparam int unsigned OffEp = OffCordicPrompt + CordicLatency;
  localparam int unsigned OffEf = OffCordicFll + CordicLatency;
  localparam int unsigned OffEc = OffCordicLinear + CordicLatency;
  localparam int unsigned OffMagEarly = OffCordicEarly + CordicLatency;
  localparam int unsigned OffMagLate = OffCordicLate + CordicLatency;
  localparam int unsigned OffLateData = OffLateRead + 1;
  localparam int unsigned OffCheckData = OffCheckRead + 1;
  localparam int unsigned OffSumU2 = OffMulFll + MulLatency;  // pll_vel + fll_vel terms
  localparam int unsigned OffSumU3 = OffSumU2 + 1;  // pll_acc + fll_acc terms
  localparam int unsigned OffSumV = OffSumU2 + AddLatency;  // F + u2
  localparam int unsigned OffSumRate = OffSumU3 + AddLatency;  // R' = R + u3
  localparam int unsigned OffSumY = OffSumV + AddLatency;  // F + u2 + prop
  localparam int unsigned OffSumFreq = OffSumRate + AddLatency;  // F' = V + R'
  localparam int unsigned OffSumCarr = OffSumY + AddLatency;  // C = Y + R'
  localparam int unsigned OffSumZ1 = OffMulAidHigh + MulLatency;  // dll_prop + aid high
  localparam int unsigned OffSumZ2 = OffMulDllVel + MulLatency;  // + aid low
  localparam int unsigned OffSumCode = OffSumZ2;  // G' = G + dll_vel
  localparam int unsigned OffSumK = OffSumZ2 + AddLatency;  // K = Z2 + G'

  // slot holding the dump at a given offset
  localparam int unsigned SlotPll = (OffMulPll - 1) / FrameCycles;
  localparam int unsigned SlotFllVel = (OffMulFll - 1) / FrameCycles;
  localparam int unsigned SlotCode = (OffMulDllProp - 1) / FrameCycles;
  localparam int unsigned SlotDone = (OffWriteBack - 1) / FrameCycles;

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic [StateWidth-1:0] wide_t;
  typedef logic [LoopWordWidth-1:0] word_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;

  typedef struct packed {
    channel_t     channel;
    channel_gen_t generation;
    chan_mode_e   mode;
    logic         valid;
  } header_t;

  typedef struct packed {
    value_t early_i;
    value_t early_q;
    value_t prompt_i;
    value_t prompt_q;
    value_t late_i;
    value_t late_q;
  } values_t;

  typedef struct packed {
    header_t header;
    values_t values;
  } entry_t;

  typedef struct packed {
    channel_t     channel;
    channel_gen_t generation;
    chan_mode_e   mode;
    logic         dump_valid;
    logic         changed;     // mode differs from the state
    logic         previous;    // previous prompt usable by the FLL
    value_t       prompt_i;
    value_t       prompt_q;
    loop_coef_t   coef;
  } slot_t;

  typedef struct packed {
    wide_t carr_freq;
    wide_t carr_rate;
    wide_t code_freq;
  } filter_t;

  function automatic word_addr_t state_addr(channel_t channel);
    return word_addr_t'({channel, 1'b0});
  endfunction

  function automatic word_addr_t coef_addr(channel_t channel);
    return word_addr_t'({channel, 1'b1});
  endfunction

  function automatic logic is_vector(chan_mode_e mode);
    return mode != ModeScalar && mode != ModeHybrid;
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

  logic accept;
  logic issue;
  logic [OccupancyWidth-1:0] occupancy_q;
  logic [2:0] norm_valid_q;
  header_t header_q[3];
  logic [5:0][AccWidth-1:0] raw_values;
  logic [5:0][ValueWidth-1:0] norm_values;
  entry_t push_entry;
  logic head_valid;
  entry_t head;

  assign dump_ready_o = !init_q && (occupancy_q < OccupancyWidth'(Channels));
  assign accept = dump_valid_i && dump_ready_o;

  // Only the header, early, prompt and late of a dump are used.
  assign raw_values = {
    dump_i.acc[TapLate].q,
    dump_i.acc[TapLate].i,
    dump_i.acc[TapPrompt].q,
    dump_i.acc[TapPrompt].i,
    dump_i.acc[TapEarly].q,
    dump_i.acc[TapEarly].i
  };

  nen_loop_norm #(
      .VALUES(6),
      .WIDTH (AccWidth)
  ) u_norm_dump (
      .clk_i  (clk_i),
      .value_i(raw_values),
      .value_o(norm_values)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= '0;
      occupancy_q  <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[1:0], accept};
      if (accept && !issue) begin
        occupancy_q <= occupancy_q + 1'b1;
      end else if (issue && !accept) begin
        occupancy_q <= occupancy_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    header_q[0] <= '{
        channel: dump_i.channel,
        generation: dump_i.generation,
        mode: dump_i.mode,
        valid: dump_i.flags.valid
    };
    header_q[1] <= header_q[0];
    header_q[2] <= header_q[1];
  end

  always_comb begin
    push_entry.header = header_q[2];
    push_entry.values.early_i = norm_values[0];
    push_entry.values.early_q = norm_values[1];
    push_entry.values.prompt_i = norm_values[2];
    push_entry.values.prompt_q = norm_values[3];
    push_entry.values.late_i = norm_values[4];
    push_entry.values.late_q = norm_values[5];
  end

  nen_loop_queue #(
      .entry_t(entry_t),
      .DEPTH  (Channels)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (norm_valid_q[2]),
      .push_data_i (push_entry),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (issue)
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
  // DISCRIMINATORS
  // ==========================================================================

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
  wide_t mul_result;

  function automatic logic signed [CordicWidth-1:0] to_cordic(value_t value);
    return CordicWidth'(value) <<< CordicFraction;
  endfunction

  always_ff @(posedge clk_i) begin
    if (token[OffEarlyData]) begin
      early_prompt_i_q <= ram_state.prompt_i;
      early_prompt_q_q <= ram_state.prompt_q;
    end
  end

  // CORDIC OPERATIONS
  always_comb begin
    cordic_valid = 1'b1;
    cordic_op = CordicTwoQuadrant;
    cordic_x = to_cordic(issued_q.prompt_i);
    cordic_y = to_cordic(issued_q.prompt_q);
    if (token[OffCordicEarly]) begin
      cordic_x = to_cordic(issued_q.early_i);
      cordic_y = to_cordic(issued_q.early_q);
    end else if (token[OffCordicLate]) begin
      cordic_x = to_cordic(issued_q.late_i);
      cordic_y = to_cordic(issued_q.late_q);
    end else if (token[OffCordicPrompt]) begin
      cordic_x = to_cordic(issued_q.prompt_i);
      cordic_y = to_cordic(issued_q.prompt_q);
    end else if (token[OffCordicFll]) begin
      cordic_op = slot_q[0].coef.fll_four_quadrant ? CordicFourQuadrant : CordicTwoQuadrant;
      cordic_x  = to_cordic(fll_norm[1]);
      cordic_y  = to_cordic(fll_norm[0]);
    end else if (token[OffCordicLinear]) begin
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
    if (token[OffCross0+MulLatency] || token[OffCross0+MulLatency+2]) begin
      product_q <= mul_result[CrossWidth-1:0];
    end
    if (token[OffCross0+MulLatency+1]) begin
      cross_q <= product_q - $signed(mul_result[CrossWidth-1:0]);
    end
    if (token[OffCross0+MulLatency+3]) begin
      dot_q <= product_q + $signed(mul_result[CrossWidth-1:0]);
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
    if (token[OffMagEarly]) begin
      magnitude_early_q <= cordic_x_out;
    end
    if (token[OffMagLate]) begin
      magnitude_sum_q  <= magnitude_early_q + cordic_x_out;
      magnitude_diff_q <= magnitude_early_q - cordic_x_out;
    end
    if (token[OffEp]) begin
      ep_q <= slot_q[(OffEp-1)/FrameCycles].dump_valid ? cordic_z_out : '0;
    end
    if (token[OffEf]) begin
      ef_q <= slot_q[(OffEf-1)/FrameCycles].previous ? cordic_z_out : '0;
    end
    if (token[OffEc]) begin
      ec_q <= (slot_q[(OffEc-1)/FrameCycles].dump_valid && cordic_x_out != '0) ? cordic_z_out : '0;
    end
  end

  // ==========================================================================
  // GAIN PRODUCTS
  // ==========================================================================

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
    mul_a = 17'(early_prompt_i_q);
    mul_b = issued_q.prompt_q;
    mul_shift = RawShift;
    if (token[OffCross0]) begin
      mul_a = 17'(early_prompt_i_q);
      mul_b = issued_q.prompt_q;
    end else if (token[OffCross0+1]) begin
      mul_a = 17'(early_prompt_q_q);
      mul_b = issued_q.prompt_i;
    end else if (token[OffCross0+2]) begin
      mul_a = 17'(early_prompt_i_q);
      mul_b = issued_q.prompt_i;
    end else if (token[OffCross0+3]) begin
      mul_a = 17'(early_prompt_q_q);
      mul_b = issued_q.prompt_q;
    end else if (token[OffMulPll]) begin
      mul_a = 17'(ep_q);
      mul_b = slot_q[SlotPll].coef.pll_prop.mant;
      mul_shift = {1'b0, slot_q[SlotPll].coef.pll_prop.shift};
    end else if (token[OffMulPll+1]) begin
      mul_a = 17'(ep_q);
      mul_b = slot_q[SlotPll].coef.pll_vel.mant;
      mul_shift = {1'b0, slot_q[SlotPll].coef.pll_vel.shift};
    end else if (token[OffMulPll+2]) begin
      mul_a = 17'(ep_q);
      mul_b = slot_q[SlotPll].coef.pll_acc.mant;
      mul_shift = {1'b0, slot_q[SlotPll].coef.pll_acc.shift};
    end else if (token[OffMulFll]) begin
      mul_a = 17'(ef_q);
      mul_b = slot_q[SlotFllVel].coef.fll_vel.mant;
      mul_shift = {1'b0, slot_q[SlotFllVel].coef.fll_vel.shift};
    end else if (token[OffMulFll+1]) begin
      mul_a = 17'(ef_q);
      mul_b = slot_q[SlotCode].coef.fll_acc.mant;
      mul_shift = {1'b0, slot_q[SlotCode].coef.fll_acc.shift};
    end else if (token[OffMulDllProp]) begin
      mul_a = 17'(ec_q);
      mul_b = slot_q[SlotCode].coef.dll_prop.mant;
      mul_shift = {1'b0, slot_q[SlotCode].coef.dll_prop.shift};
    end else if (token[OffMulAidHigh]) begin
      // carrier correction times the aid, high half weighted by 2^16
      mul_a = 17'($signed(carr_correction[CarrPhaseWidth-1:16]));
      mul_b = slot_q[SlotCode].coef.code_aid.mant;
      mul_shift = {1'b0, slot_q[SlotCode].coef.code_aid.shift} + 7'd16;
    end else if (token[OffMulAidLow]) begin
      mul_a = {1'b0, carr_correction[15:0]};
      mul_b = slot_q[SlotCode].coef.code_aid.mant;
      mul_shift = {1'b0, slot_q[SlotCode].coef.code_aid.shift};
    end else if (token[OffMulDllVel]) begin
      mul_a = 17'(ec_q);
      mul_b = slot_q[SlotCode].coef.dll_vel.mant;
      mul_shift = {1'b0, slot_q[SlotCode].coef.dll_vel.shift};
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
    if (token[OffMulPll+MulLatency]) begin
      term_pll_prop_q <= mul_result;
    end
    if (token[OffMulPll+MulLatency+1]) begin
      term_pll_vel_q <= mul_result;
    end
    if (token[OffMulPll+MulLatency+2]) begin
      term_pll_acc_q <= mul_result;
    end
    if (token[OffMulDllProp+MulLatency]) begin
      term_dll_prop_q <= mul_result;
    end
    if (token[OffMulAidLow+MulLatency]) begin
      term_aid_low_q <= mul_result;
    end
    if (token[OffLateData]) begin
      filter_q <= slot_q[(OffLateData-1)/FrameCycles].changed ? '0 : '{
          carr_freq: ram_state.carr_freq,
          carr_rate: ram_state.carr_rate,
          code_freq: ram_state.code_freq
      };
    end
  end

  // CARRIER
  nen_loop_add64 u_sum_u2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumU2]),
      .a_i    (term_pll_vel_q),
      .b_i    (mul_result),
      .sum_o  (sum_u2)
  );

  nen_loop_add64 u_sum_u3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumU3]),
      .a_i    (term_pll_acc_q),
      .b_i    (mul_result),
      .sum_o  (sum_u3)
  );

  nen_loop_add64 u_sum_v (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumV]),
      .a_i    (filter_q.carr_freq),
      .b_i    (sum_u2),
      .sum_o  (sum_v)
  );

  nen_loop_add64 u_sum_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumV]),
      .a_i    (sum_u2),
      .b_i    (term_pll_prop_q),
      .sum_o  (sum_x)
  );

  nen_loop_add64 u_sum_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumRate]),
      .a_i    (filter_q.carr_rate),
      .b_i    (sum_u3),
      .sum_o  (sum_rate)
  );

  nen_loop_add64 u_sum_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumY]),
      .a_i    (filter_q.carr_freq),
      .b_i    (sum_x),
      .sum_o  (sum_y)
  );

  nen_loop_add64 u_sum_freq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumFreq]),
      .a_i    (sum_v),
      .b_i    (sum_rate),
      .sum_o  (sum_freq)
  );

  nen_loop_add64 u_sum_carr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumCarr]),
      .a_i    (sum_y),
      .b_i    (sum_rate),
      .sum_o  (carr_full)
  );

  // CODE
  nen_loop_add64 u_sum_z1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumZ1]),
      .a_i    (term_dll_prop_q),
      .b_i    (mul_result),
      .sum_o  (sum_z1)
  );

  nen_loop_add64 u_sum_z2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumZ2]),
      .a_i    (sum_z1),
      .b_i    (term_aid_low_q),
      .sum_o  (sum_z2)
  );

  nen_loop_add64 u_sum_code (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumCode]),
      .a_i    (filter_q.code_freq),
      .b_i    (mul_result),
      .sum_o  (sum_code)
  );

  nen_loop_add64 u_sum_k (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(token[OffSumK]),
      .a_i    (sum_z2),
      .b_i    (sum_code),
      .sum_o  (sum_k)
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
      update_q.code_correction <= (slot_q[SlotDone].mode == ModeScalar) ?
          sum_k[StateWidth-1:CodeShift] : '0;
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
  logic [ 7:0] ram_users;
  logic [ 4:0] cordic_users;
  logic [12:0] mul_users;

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
  assign cordic_users = {
    token[OffCordicEarly],
    token[OffCordicLate],
    token[OffCordicPrompt],
    token[OffCordicFll],
    token[OffCordicLinear]
  };
  assign mul_users = {
    token[OffCross0],
    token[OffCross0+1],
    token[OffCross0+2],
    token[OffCross0+3],
    token[OffMulPll],
    token[OffMulPll+1],
    token[OffMulPll+2],
    token[OffMulFll],
    token[OffMulFll+1],
    token[OffMulDllProp],
    token[OffMulAidHigh],
    token[OffMulAidLow],
    token[OffMulDllVel]
  };

  RamOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_users));

  CordicOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cordic_users));

  MulOneUser :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      mul_users
  ) && (mul_active == |mul_users));

  CordicResultOnTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cordic_valid |-> ##(CordicLatency) cordic_valid_out);

  OccupancyBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OccupancyWidth'(Channels));

  IssueOnFrameStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> phase_q == '0 && head_valid);

  NoAcceptDuringInit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !accept);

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

  ChannelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> 32'(dump_i.channel) < Channels);

  DumpHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(
      dump_i
  ));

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
