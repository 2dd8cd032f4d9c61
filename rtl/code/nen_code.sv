// Chip generator of one lane, filling context chip windows from an LFSR pair or the memory-code RAM.
module nen_code
  import nen_pkg::*;
#(
    // The configuration is taken for a uniform parameter interface, and no field of it sizes this unit.
    /* verilator lint_off UNUSEDPARAM */
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type fill_req_t = code_fill_req_t,
    parameter type fill_rsp_t = code_fill_rsp_t,
    parameter type ram_req_t = code_ram_req_t,
    parameter type ram_rsp_t = code_ram_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  fill_req_t req_i,
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output fill_rsp_t rsp_o,
    output logic      ram_req_valid_o,
    input  logic      ram_req_ready_i,
    output ram_req_t  ram_req_o,
    input  ram_rsp_t  ram_rsp_i
);

  localparam int unsigned WordWidth = 64;
  localparam int unsigned BitWidth = $clog2(WordWidth);
  localparam int unsigned WordDepth = 2;

  // The reset phase keeps the request port closed until the first cycle after reset.
  typedef enum logic [1:0] {
    PhaseReset,
    PhaseIdle,
    PhaseSetup,
    PhaseRun
  } phase_e;

  phase_e                                   phase_q;

  // REQUEST REGISTERS
  code_source_e                             source_q;
  logic            [         LfsrWidth-1:0] g1_feedback_q;
  logic            [         LfsrWidth-1:0] g1_output_q;
  logic            [         LfsrWidth-1:0] g1_init_q;
  logic            [         LfsrWidth-1:0] g2_feedback_q;
  logic            [         LfsrWidth-1:0] g2_output_q;
  logic            [         LfsrWidth-1:0] g2_init_q;
  logic            [     CodeChipWidth-1:0] g1_restart_q;
  logic            [     CodeChipWidth-1:0] g2_restart_q;
  logic            [     CodeChipWidth-1:0] length_q;
  logic            [     CodeChipWidth-1:0] secondary_length_q;
  logic            [  CodeRamAddrWidth-1:0] memory_base_q;
  logic            [  CodeRamAddrWidth-1:0] secondary_base_q;
  logic            [  WindowCountWidth-1:0] count_q;

  // DERIVED IN SETUP
  logic                                     g1_restart_on_q;
  logic                                     g2_restart_on_q;
  logic            [     CodeChipWidth-1:0] g1_restart_last_q;  // count before the restart shift
  logic            [     CodeChipWidth-1:0] g2_restart_last_q;
  logic            [     CodeChipWidth-1:0] chip_last_q;
  logic            [     CodeChipWidth-1:0] secondary_last_q;
  logic                                     secondary_on_q;
  logic                                     primary_single_q;  // whole period in one word
  logic                                     secondary_single_q;

  // GENERATOR STATE
  code_gen_state_t                          state_q;
  logic            [  WindowCountWidth-1:0] remaining_q;
  logic            [  WindowCountWidth-1:0] position_q;
  logic            [       WindowChips-1:0] chips_q;

  // RESPONSE
  logic                                     rsp_valid_q;
  fill_rsp_t                                rsp_q;

  // WORD QUEUES AND RAM PORT
  logic                                     primary_start;
  logic                                     secondary_start;
  logic                                     primary_pop;
  logic                                     secondary_pop;
  logic                                     primary_valid;
  logic                                     secondary_valid;
  logic            [         WordWidth-1:0] primary_word;
  logic            [         WordWidth-1:0] secondary_word;
  logic                                     primary_want;
  logic                                     secondary_want;
  logic                                     secondary_empty;
  logic            [  CodeRamAddrWidth-1:0] primary_addr;
  logic            [  CodeRamAddrWidth-1:0] secondary_addr;
  logic                                     primary_issue;
  logic                                     secondary_issue;
  logic                                     primary_fill;
  logic                                     secondary_fill;
  logic                                     primary_busy;
  logic                                     secondary_busy;

  logic                                     port_valid_q;
  logic            [  CodeRamAddrWidth-1:0] port_addr_q;
  logic                                     port_secondary_q;
  logic                                     port_free;
  logic            [CodeRamReadLatency-1:0] flight_q;  // granted reads by age
  logic            [CodeRamReadLatency-1:0] flight_secondary_q;

  // STEP CONTROL
  logic                                     accept;
  logic                                     step;
  logic                                     finish;
  logic                                     period_end;
  logic                                     primary_bit;
  logic                                     secondary_bit;
  logic                                     chip_bit;
  logic                                     g1_restart;
  logic                                     g2_restart;
  logic            [         LfsrWidth-1:0] g1_shifted;
  logic            [         LfsrWidth-1:0] g2_shifted;
  logic                                     secondary_wrap;
  logic            [     CodeChipWidth-1:0] length_last;
  logic            [     CodeChipWidth-1:0] secondary_length_last;

  assign accept = req_valid_i && req_ready_o;
  assign req_ready_o = (phase_q == PhaseIdle) && !primary_busy && !secondary_busy;

  // ACCEPT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= CodeLfsr;
      g1_feedback_q <= '0;
      g1_output_q <= '0;
      g1_init_q <= '0;
      g2_feedback_q <= '0;
      g2_output_q <= '0;
      g2_init_q <= '0;
      g1_restart_q <= '0;
      g2_restart_q <= '0;
      length_q <= '0;
      secondary_length_q <= '0;
      memory_base_q <= '0;
      secondary_base_q <= '0;
      count_q <= '0;
    end else if (accept) begin
      source_q <= req_i.cfg.source;
      g1_feedback_q <= req_i.cfg.g1_feedback;
      g1_output_q <= req_i.cfg.g1_output;
      g1_init_q <= req_i.cfg.g1_init;
      g2_feedback_q <= req_i.cfg.g2_feedback;
      g2_output_q <= req_i.cfg.g2_output;
      g2_init_q <= req_i.cfg.g2_init;
      g1_restart_q <= req_i.cfg.g1_restart;
      g2_restart_q <= req_i.cfg.g2_restart;
      length_q <= req_i.cfg.length;
      secondary_length_q <= req_i.cfg.secondary_length;
      memory_base_q <= req_i.cfg.memory_base;
      secondary_base_q <= req_i.cfg.secondary_base;
      count_q <= req_i.count;
    end
  end

  // SETUP
  assign length_last = length_q - 1'b1;
  assign secondary_length_last = secondary_length_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_restart_on_q <= 1'b0;
      g2_restart_on_q <= 1'b0;
      g1_restart_last_q <= '0;
      g2_restart_last_q <= '0;
      chip_last_q <= '0;
      secondary_last_q <= '0;
      secondary_on_q <= 1'b0;
      primary_single_q <= 1'b0;
      secondary_single_q <= 1'b0;
    end else if (phase_q == PhaseSetup) begin
      g1_restart_on_q <= g1_restart_q != '0;
      g2_restart_on_q <= g2_restart_q != '0;
      g1_restart_last_q <= g1_restart_q - 1'b1;
      g2_restart_last_q <= g2_restart_q - 1'b1;
      chip_last_q <= length_last;
      secondary_last_q <= secondary_length_last;
      secondary_on_q <= secondary_length_q != '0;
      primary_single_q <= length_last[CodeChipWidth-1:BitWidth] == '0;
      secondary_single_q <= secondary_length_last[CodeChipWidth-1:BitWidth] == '0;
    end
  end

  assign primary_start = (phase_q == PhaseSetup) && (source_q == CodeMemory);
  assign secondary_start = (phase_q == PhaseSetup) && (secondary_length_q != '0);

  // CHIP
  assign primary_bit = (source_q == CodeMemory) ? primary_word[state_q.chip[BitWidth-1:0]] :
      ^(state_q.g1_state & g1_output_q) ^ ^(state_q.g2_state & g2_output_q);
  assign secondary_bit = secondary_on_q && secondary_word[state_q.secondary_index[BitWidth-1:0]];
  assign chip_bit = primary_bit ^ secondary_bit;

  assign step = (phase_q == PhaseRun) && (remaining_q != '0) &&
      ((source_q == CodeLfsr) || primary_valid) && (!secondary_on_q || secondary_valid);
  assign finish = (phase_q == PhaseRun) && (remaining_q == '0) && (!rsp_valid_q || rsp_ready_i);

  // NEXT STATE
  assign period_end = state_q.chip == chip_last_q;
  assign g1_shifted = {state_q.g1_state[LfsrWidth-2:0], ^(state_q.g1_state & g1_feedback_q)};
  assign g2_shifted = {state_q.g2_state[LfsrWidth-2:0], ^(state_q.g2_state & g2_feedback_q)};
  assign g1_restart = g1_restart_on_q && (state_q.g1_count == g1_restart_last_q);
  assign g2_restart = g2_restart_on_q && (state_q.g2_count == g2_restart_last_q);
  assign secondary_wrap = !secondary_on_q || (state_q.secondary_index == secondary_last_q);

  // A period end in a single-word code stays on the same word, so that word is kept.
  assign primary_pop = step && (source_q == CodeMemory) &&
      ((&state_q.chip[BitWidth-1:0] && !period_end) || (period_end && !primary_single_q));
  assign secondary_pop = step && secondary_on_q && period_end &&
      ((&state_q.secondary_index[BitWidth-1:0] && !secondary_wrap) ||
       (secondary_wrap && !secondary_single_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseReset;
      state_q <= '0;
      remaining_q <= '0;
      position_q <= '0;
    end else begin
      unique case (phase_q)
        PhaseReset: begin
          phase_q <= PhaseIdle;
        end
        PhaseIdle: begin
          if (accept) begin
            phase_q <= PhaseSetup;
            state_q <= req_i.state;
            remaining_q <= req_i.count;
            position_q <= '0;
          end
        end
        PhaseSetup: begin
          phase_q <= PhaseRun;
        end
        PhaseRun: begin
          if (finish) begin
            phase_q <= PhaseIdle;
          end
          if (step) begin
            remaining_q <= remaining_q - 1'b1;
            position_q  <= position_q + 1'b1;

            if (source_q == CodeLfsr) begin
              if (period_end || g1_restart) begin
                state_q.g1_state <= g1_init_q;
                state_q.g1_count <= '0;
              end else begin
                state_q.g1_state <= g1_shifted;
                state_q.g1_count <= state_q.g1_count + 1'b1;
              end
              if (period_end || g2_restart) begin
                state_q.g2_state <= g2_init_q;
                state_q.g2_count <= '0;
              end else begin
                state_q.g2_state <= g2_shifted;
                state_q.g2_count <= state_q.g2_count + 1'b1;
              end
            end

            if (period_end) begin
              state_q.chip <= '0;
              state_q.secondary_index <= secondary_wrap ? '0 : state_q.secondary_index + 1'b1;
            end else begin
              state_q.chip <= state_q.chip + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // WINDOW
  always_ff @(posedge clk_i) begin
    if (phase_q == PhaseSetup) begin
      chips_q <= '0;
    end else begin
      for (int j = 0; j < WindowChips; j++) begin
        if (step && position_q == WindowCountWidth'(j)) begin
          chips_q[j] <= chip_bit;
        end
      end
    end
  end

  // RESPONSE BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (finish) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      rsp_q.chips <= chips_q;
      rsp_q.count <= count_q;
      rsp_q.state <= state_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // WORD QUEUES
  nen_code_words #(
      .Depth(WordDepth)
  ) u_primary (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (primary_start),
      .base_i      (memory_base_q),
      .first_i     (state_q.chip[CodeChipWidth-1:BitWidth]),
      .last_i      (length_last[CodeChipWidth-1:BitWidth]),
      .stop_i      (finish),
      .pop_i       (primary_pop),
      .head_valid_o(primary_valid),
      .head_o      (primary_word),
      .want_o      (primary_want),
      // Only the secondary queue claims the port when empty.
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .addr_o      (primary_addr),
      .issue_i     (primary_issue),
      .fill_i      (primary_fill),
      .data_i      (ram_rsp_i.rdata),
      .busy_o      (primary_busy)
  );

  nen_code_words #(
      .Depth(WordDepth)
  ) u_secondary (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (secondary_start),
      .base_i      (secondary_base_q),
      .first_i     (state_q.secondary_index[CodeChipWidth-1:BitWidth]),
      .last_i      (secondary_length_last[CodeChipWidth-1:BitWidth]),
      .stop_i      (finish),
      .pop_i       (secondary_pop),
      .head_valid_o(secondary_valid),
      .head_o      (secondary_word),
      .want_o      (secondary_want),
      .empty_o     (secondary_empty),
      .addr_o      (secondary_addr),
      .issue_i     (secondary_issue),
      .fill_i      (secondary_fill),
      .data_i      (ram_rsp_i.rdata),
      .busy_o      (secondary_busy)
  );

  // RAM PORT
  // An empty secondary queue goes first, because no chip can be made without its word. Otherwise the primary
  // queue goes first, because it reads up to one word per 64 chips and the secondary one word per code period.
  assign port_free = !port_valid_q || ram_req_ready_i;
  assign secondary_issue = port_free && secondary_want && (secondary_empty || !primary_want);
  assign primary_issue = port_free && primary_want && !secondary_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_addr_q <= '0;
      port_secondary_q <= 1'b0;
    end else if (secondary_issue || primary_issue) begin
      port_valid_q <= 1'b1;
      port_addr_q <= secondary_issue ? secondary_addr : primary_addr;
      port_secondary_q <= secondary_issue;
    end else if (ram_req_ready_i) begin
      port_valid_q <= 1'b0;
    end
  end

  always_comb begin
    ram_req_o = '0;
    ram_req_o.addr = port_addr_q;
  end
  assign ram_req_valid_o = port_valid_q;

  // READS IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      flight_secondary_q <= '0;
    end else begin
      flight_q <= {flight_q[CodeRamReadLatency-2:0], port_valid_q && ram_req_ready_i};
      flight_secondary_q <= {flight_secondary_q[CodeRamReadLatency-2:0], port_secondary_q};
    end
  end

  assign primary_fill = flight_q[CodeRamReadLatency-1] && !flight_secondary_q[CodeRamReadLatency-1];
  assign secondary_fill = flight_q[CodeRamReadLatency-1] && flight_secondary_q[CodeRamReadLatency-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  CountInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> 32'(req_i.count) <= WindowChips);

  ResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

  RamRequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_valid_o && !ram_req_ready_i |=> ram_req_valid_o && $stable(
      ram_req_o
  ));

  RamLatency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_rsp_i.valid == flight_q[CodeRamReadLatency-1]);

  LfsrNoStall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase_q == PhaseRun) && (source_q == CodeLfsr) && !secondary_on_q && (remaining_q != '0)
      |-> step);

  FinishIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |=> (phase_q == PhaseIdle) && rsp_valid_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
