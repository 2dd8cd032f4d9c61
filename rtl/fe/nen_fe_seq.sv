// Front-end sequencer: pops the band FIFO, restores every index and orders fills with the pipeline.
module nen_fe_seq
  import nen_pkg::*;
#(
    parameter int unsigned LATENCY = 19  // cycles from an issue to its result on done_valid_i
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          run_i,            // band out of reset in the core's view
    // FIFO read side
    input  logic          fifo_valid_i,
    input  fifo_entry_t   fifo_data_i,
    output logic          fifo_pop_o,
    // settings
    input  fe_cfg_t       cfg_i,
    input  logic          cfg_commit_i,
    output fe_cfg_t       cfg_staged_o,
    output logic          cfg_pending_o,
    output sample_index_t cfg_index_o,
    // pipeline
    output logic          issue_valid_o,
    output fe_token_t     issue_token_o,
    input  logic          done_valid_i,     // entry leaving the requantizer
    input  sample_t       done_sample_i,
    input  logic          done_rf_valid_i,
    input  logic          done_blanked_i,
    input  logic          done_cfg_load_i,
    // ring side
    output logic          out_valid_o,
    output fe_sample_t    out_o,
    output logic          flush_o,
    output logic          restart_o         // restart after a jump, not the first after a reset
);

  localparam int unsigned HalfWidth = SampleIndexWidth / 2;
  localparam int unsigned FillWidth = $clog2(RingSamples + 1);
  localparam int unsigned FlightWidth = 3;

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [FillWidth-1:0] fill_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateLow,
    StateHigh,
    StateDecide,
    StateDrain,
    StateFill,
    StateIssue
  } state_e;

  // SEQUENCER STATE
  state_e state_q;
  fifo_entry_t entry_q;
  sample_index_t last_q;  // index of the previous entry popped
  logic started_q;  // a previous entry exists since the reset
  logic restart_q;  // the entry in hand restarts the ring
  logic carry_q;
  half_t missing_low_q;
  half_t missing_high_q;
  fill_t fill_q;
  logic [FlightWidth-1:0] in_flight_q;
  logic marker_in_flight_q;
  logic cfg_pending_q;
  fe_cfg_t cfg_staged_q;
  sample_index_t cfg_index_q;
  logic issue;
  logic restart;
  logic fill_issue;
  logic fill_out;
  logic flush;
  logic jump_small;
  logic [HalfWidth:0] low_sum;

  assign fifo_pop_o = (state_q == StateIdle) && fifo_valid_i && run_i;
  assign low_sum = {1'b0, entry_q.index[HalfWidth-1:0]} + {1'b0, ~last_q[HalfWidth-1:0]};
  assign jump_small = (missing_high_q == '0) && (missing_low_q <= half_t'(RingSamples));
  assign restart = !started_q || !jump_small;
  assign issue = ((state_q == StateDecide) && started_q && !restart_q && jump_small &&
                  (missing_low_q == '0)) || (state_q == StateIssue);
  assign fill_issue = (state_q == StateFill);
  assign flush = (state_q == StateDrain) && (in_flight_q == '0);

  // The missing count is n - p - 1, formed as n + ~p over two cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StateIdle;
      entry_q        <= '0;
      last_q         <= '0;
      started_q      <= 1'b0;
      restart_q      <= 1'b0;
      carry_q        <= 1'b0;
      missing_low_q  <= '0;
      missing_high_q <= '0;
      fill_q         <= '0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (fifo_pop_o) begin
            entry_q <= fifo_data_i;
            state_q <= StateLow;
          end
        end
        StateLow: begin
          {carry_q, missing_low_q} <= low_sum;
          state_q <= StateHigh;
        end
        StateHigh: begin
          missing_high_q <= entry_q.index[SampleIndexWidth-1:HalfWidth] +
              ~last_q[SampleIndexWidth-1:HalfWidth] + half_t'(carry_q);
          state_q <= StateDecide;
        end
        StateDecide: begin
          last_q    <= entry_q.index;
          started_q <= 1'b1;
          restart_q <= restart;
          fill_q    <= fill_t'(missing_low_q);
          if (!issue) state_q <= restart ? StateDrain : StateFill;
          else state_q <= StateIdle;
        end
        StateDrain: begin
          if (in_flight_q == '0) begin
            fill_q  <= fill_t'(entry_q.index[BlockOffsetWidth-1:0]);
            state_q <= (entry_q.index[BlockOffsetWidth-1:0] == '0) ? StateIssue : StateFill;
          end
        end
        StateFill: begin
          fill_q <= fill_q - 1'b1;
          if (fill_q == fill_t'(1)) state_q <= StateIssue;
        end
        StateIssue: begin
          restart_q <= 1'b0;
          state_q   <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // FILL DELAY
  // A fill passes a delay line as long as the pipeline, so it leaves between the results of the
  // entries issued before and after it and the sequencer need not wait for the pipeline to drain.
  logic [LATENCY-1:0] fill_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_delay_q <= '0;
    end else begin
      fill_delay_q <= {fill_delay_q[LATENCY-2:0], fill_issue};
    end
  end

  assign fill_out = fill_delay_q[LATENCY-1];

  // Only restarts after the first entry since the reset are counted.
  logic restart_after_start_q;

  assign flush_o   = flush;
  assign restart_o = flush && restart_after_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_after_start_q <= 1'b0;
    end else if (state_q == StateDecide) begin
      restart_after_start_q <= started_q && !jump_small;
    end
  end

  // IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (issue && !done_valid_i) begin
      in_flight_q <= in_flight_q + 1'b1;
    end else if (!issue && done_valid_i) begin
      in_flight_q <= in_flight_q - 1'b1;
    end
  end

  // SETTINGS
  // A new marker waits until the previous one has left the pipeline, so the staged settings
  // stay stable while any stage may still load them.
  logic marker;

  assign marker = issue && cfg_pending_q && !marker_in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pending_q      <= 1'b1;
      marker_in_flight_q <= 1'b0;
      cfg_staged_q       <= '0;
      cfg_index_q        <= '0;
    end else begin
      if (cfg_commit_i) begin
        cfg_pending_q <= 1'b1;
      end else if (marker) begin
        cfg_pending_q <= 1'b0;
      end
      if (marker) begin
        marker_in_flight_q <= 1'b1;
        cfg_staged_q       <= cfg_i;
        cfg_index_q        <= entry_q.index;
      end else if (done_valid_i && done_cfg_load_i) begin
        marker_in_flight_q <= 1'b0;
      end
    end
  end

  assign cfg_staged_o  = cfg_staged_q;
  assign cfg_pending_o = cfg_pending_q;
  assign cfg_index_o   = cfg_index_q;

  // ISSUE
  logic issue_valid_q;
  fe_token_t issue_token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_token_q <= '{
          rf_valid: entry_q.valid,
          blanked: 1'b0,
          cfg_load: marker,
          q: FeDataWidth'(entry_q.sample.q),
          i: FeDataWidth'(entry_q.sample.i)
      };
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_token_o = issue_token_q;

  // OUTPUT INDEX
  // The low and high halves increment in parallel, so no stage holds a 64-bit carry chain.
  half_t out_low_q;
  half_t out_high_q;
  logic  advance;

  assign advance = fill_out || done_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_low_q  <= '0;
      out_high_q <= '0;
    end else if (flush) begin
      out_low_q  <= {entry_q.index[HalfWidth-1:BlockOffsetWidth], BlockOffsetWidth'(0)};
      out_high_q <= entry_q.index[SampleIndexWidth-1:HalfWidth];
    end else if (advance) begin
      out_low_q <= out_low_q + 1'b1;
      if (out_low_q == '1) out_high_q <= out_high_q + 1'b1;
    end
  end

  // OUTPUT
  logic out_valid_q;
  fe_sample_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= advance;
      if (advance) begin
        out_q.index    <= {out_high_q, out_low_q};
        out_q.sample   <= fill_out ? '0 : done_sample_i;
        out_q.gap      <= !fill_out && !done_rf_valid_i;
        out_q.overflow <= fill_out;
        out_q.blanked  <= !fill_out && done_blanked_i;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  FillBetweenResults :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_out |-> !done_valid_i);

  DrainOnlyToRestart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StateDrain |-> restart_q);

  FillCountPositive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StateFill |-> fill_q != '0);

  FlushAfterFills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> fill_delay_q == '0);

  // A gap of k indices holds the sequencer for k + 5 cycles from its pop, less than the
  // k + 1 sample periods it stands for, so the FIFO drains after an overflow.
  GapFillsAtOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateDecide && !issue && !restart |=> state_q == StateFill);

  FillCountsDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateFill && fill_q != fill_t'(1) |=> state_q == StateFill);

  FillEndsWithIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateFill && fill_q == fill_t'(1) |=> state_q == StateIssue);

  // The delay line must match the pipeline, or fills and results would leave out of order.
  logic [LATENCY-1:0] issue_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_delay_q <= '0;
    end else begin
      issue_delay_q <= {issue_delay_q[LATENCY-2:0], issue};
    end
  end

  PipelineLatencyMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_delay_q[LATENCY-1] == done_valid_i);

  IssueFourApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |=> !issue [* 3]);

  FlightBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 3'd6);

  sample_index_t previous_index_q;
  logic previous_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_index_q <= '0;
    end else if (flush) begin
      previous_valid_q <= 1'b0;
    end else if (out_valid_q) begin
      previous_valid_q <= 1'b1;
      previous_index_q <= out_q.index;
    end
  end

  OutputConsecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && previous_valid_q |-> out_q.index == previous_index_q + 1'b1);

  FirstOutputStartsBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !previous_valid_q |-> out_q.index[BlockOffsetWidth-1:0] == '0);
`endif

endmodule
