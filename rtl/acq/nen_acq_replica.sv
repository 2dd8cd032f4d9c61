// Code replica of a job at the point rate, from the lane code generator started at the period start.
module nen_acq_replica
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter type code_req_t = nen_pkg::code_ram_req_t,
    parameter type code_rsp_t = nen_pkg::code_ram_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  code_cfg_t                       code_i,
    input  logic        [CodeChipWidth-1:0] start_chip_i,
    input  logic        [AcqPhaseWidth-1:0] code_step_i,
    input  logic        [ AcqLog2Width-1:0] log2_points_i,
    input  logic                            half_i,
    output logic                            busy_o,
    // one replica point per valid, +A, -A or 0 with A = 2^(15 - log2 N)
    output logic                            out_valid_o,
    output logic signed [ AcqSpecWidth-1:0] out_value_o,
    // code RAM port
    output logic                            ram_req_valid_o,
    input  logic                            ram_req_ready_i,
    output code_req_t                       ram_req_o,
    input  code_rsp_t                       ram_rsp_i
);

  typedef enum logic [2:0] {
    ReplicaIdle,
    ReplicaSkip,  // generator advancing to the start chip
    ReplicaRun,
    ReplicaDrain  // a fill still on its way
  } replica_state_e;

  replica_state_e                         state_q;
  code_cfg_t                              code_q;
  logic            [   CodeChipWidth-1:0] skip_q;  // chips still to skip
  logic            [   AcqPhaseWidth-1:0] step_q;
  logic            [   AcqPhaseWidth-1:0] phase_q;
  logic            [       AcqLagWidth:0] point_q;
  logic            [       AcqLagWidth:0] points_q;
  logic            [       AcqLagWidth:0] coded_q;  // points that take chips
  logic            [    AcqSpecWidth-1:0] amplitude_q;
  code_gen_state_t                        gen_state_q;  // state for the next fill
  logic                                   request_q;  // a fill request is waiting
  logic                                   flight_q;  // a fill is accepted and not yet answered
  logic            [     WindowChips-1:0] chips_q;
  logic            [WindowCountWidth-1:0] chip_count_q;
  logic            [WindowCountWidth-1:0] chip_index_q;

  code_fill_req_t                         fill_req;
  code_fill_rsp_t                         fill_rsp;
  logic                                   fill_req_ready;
  logic                                   fill_rsp_valid;
  logic                                   fill_rsp_ready;
  logic                                   fill_accept;
  logic                                   fill_return;

  // FILLS
  always_comb begin
    fill_req = '0;
    fill_req.cfg = code_q;
    fill_req.state = gen_state_q;
    fill_req.count = (state_q == ReplicaSkip && skip_q < CodeChipWidth'(WindowChips)) ?
        WindowCountWidth'(skip_q) : WindowCountWidth'(WindowChips);
  end

  assign fill_accept = request_q && fill_req_ready;

  nen_code #(
      .ram_req_t(code_req_t),
      .ram_rsp_t(code_rsp_t)
  ) u_code (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (request_q),
      .req_ready_o    (fill_req_ready),
      .req_i          (fill_req),
      .rsp_valid_o    (fill_rsp_valid),
      .rsp_ready_i    (fill_rsp_ready),
      .rsp_o          (fill_rsp),
      .ram_req_valid_o(ram_req_valid_o),
      .ram_req_ready_i(ram_req_ready_i),
      .ram_req_o      (ram_req_o),
      .ram_rsp_i      (ram_rsp_i)
  );

  // POINTS
  logic chip_ready;
  logic coded;
  logic emit;
  logic carry;
  logic [AcqPhaseWidth-1:0] phase_next;
  logic window_empty;

  assign window_empty = chip_index_q == chip_count_q;
  assign coded = point_q < coded_q;
  assign chip_ready = !window_empty;
  assign emit = (state_q == ReplicaRun) && (point_q < points_q) && (!coded || chip_ready);
  assign {carry, phase_next} = {1'b0, phase_q} + {1'b0, step_q};

  // A new window is taken when the last one is used up, or when a skip fill returns.
  assign fill_rsp_ready = (state_q == ReplicaSkip) || (state_q == ReplicaDrain) ||
      ((state_q == ReplicaRun) && (window_empty || (emit && coded && carry &&
       chip_index_q + 1'b1 == chip_count_q)));
  assign fill_return = fill_rsp_valid && fill_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReplicaIdle;
      code_q <= '0;
      skip_q <= '0;
      step_q <= '0;
      phase_q <= '0;
      point_q <= '0;
      points_q <= '0;
      coded_q <= '0;
      amplitude_q <= '0;
      gen_state_q <= '0;
      request_q <= 1'b0;
      flight_q <= 1'b0;
      chips_q <= '0;
      chip_count_q <= '0;
      chip_index_q <= '0;
    end else begin
      if (fill_accept) begin
        request_q <= 1'b0;
        flight_q  <= 1'b1;
      end
      if (fill_return) begin
        flight_q <= 1'b0;
        gen_state_q <= fill_rsp.state;
      end

      unique case (state_q)
        ReplicaIdle: begin
          if (start_i) begin
            // the period start, with no secondary code and no subcarrier
            code_q <= code_i;
            code_q.secondary_base <= '0;
            code_q.secondary_length <= '0;
            code_q.subcarrier <= '0;
            gen_state_q <= '{
                g1_state: code_i.g1_init,
                g2_state: code_i.g2_init,
                g1_count: '0,
                g2_count: '0,
                chip: '0,
                secondary_index: '0
            };
            skip_q <= start_chip_i;
            step_q <= code_step_i;
            phase_q <= '0;
            point_q <= '0;
            points_q <= (AcqLagWidth + 1)'(32'd1 << log2_points_i);
            coded_q <= (AcqLagWidth + 1)'(32'd1 << log2_points_i) >> half_i;
            amplitude_q <= AcqSpecWidth'(32'd1 << (AcqSpecScaleLog2 - 32'(log2_points_i)));
            chip_count_q <= '0;
            chip_index_q <= '0;
            request_q <= 1'b1;
            state_q <= (start_chip_i == '0) ? ReplicaRun : ReplicaSkip;
          end
        end

        ReplicaSkip: begin
          if (fill_return) begin
            skip_q <= skip_q - CodeChipWidth'(fill_rsp.count);
            request_q <= 1'b1;
            if (skip_q == CodeChipWidth'(fill_rsp.count)) begin
              state_q <= ReplicaRun;
            end
          end
        end

        ReplicaRun: begin
          if (fill_return) begin
            chips_q <= fill_rsp.chips;
            chip_count_q <= fill_rsp.count;
            chip_index_q <= '0;
            request_q <= 1'b1;
          end else if (emit && coded && carry) begin
            chip_index_q <= chip_index_q + 1'b1;
          end
          if (emit) begin
            point_q <= point_q + 1'b1;
            if (coded) begin
              phase_q <= phase_next;
            end
            if (point_q == points_q - 1'b1) begin
              state_q <= ReplicaDrain;
            end
          end
        end

        ReplicaDrain: begin
          // the last request may still be waiting or on its way
          if (request_q && !fill_accept) begin
            request_q <= 1'b0;
          end
          if (!flight_q && !(request_q && fill_accept) && !fill_rsp_valid) begin
            state_q <= ReplicaIdle;
          end
        end

        default: state_q <= ReplicaIdle;
      endcase
    end
  end

  assign busy_o = (state_q != ReplicaIdle);
  assign out_valid_o = emit;
  // Scaled before the forward transform, so the twiddle rounding stays small against the code spectrum.
  assign out_value_o = !coded ? '0 : chips_q[chip_index_q[$clog2(
      WindowChips
  )-1:0]] ? -$signed(
      amplitude_q
  ) : $signed(
      amplitude_q
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OneFillAtATime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_accept |-> !flight_q);

  StartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == ReplicaIdle);

  ChipInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && coded |-> chip_index_q < chip_count_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
