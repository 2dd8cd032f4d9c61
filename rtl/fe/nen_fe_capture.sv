// Sample-domain capture of one band: input register, sample counter and drop counter.
module nen_fe_capture
  import nen_pkg::*;
(
    input  logic                              sample_clk_i,
    input  logic                              sample_rst_ni,
    input  logic                              rf_valid_i,
    input  logic signed [SampleRailWidth-1:0] rf_i_i,
    input  logic signed [SampleRailWidth-1:0] rf_q_i,
    output logic                              wr_valid_o,
    input  logic                              wr_ready_i,
    output fifo_entry_t                       wr_data_o,
    output logic        [   FeCountWidth-1:0] dropped_gray_o
);

  // INPUT REGISTER AND COUNTER
  logic          captured_q;
  logic          valid_q;
  sample_t       sample_q;
  sample_index_t index_q;
  sample_index_t counter_q;

  always_ff @(posedge sample_clk_i or negedge sample_rst_ni) begin
    if (!sample_rst_ni) begin
      captured_q <= 1'b0;
      valid_q    <= 1'b0;
      sample_q   <= '0;
      index_q    <= '0;
      counter_q  <= '0;
    end else begin
      captured_q <= 1'b1;
      valid_q    <= rf_valid_i;
      sample_q   <= '{q: rf_q_i, i: rf_i_i};
      index_q    <= counter_q;
      counter_q  <= counter_q + 1'b1;
    end
  end

  assign wr_valid_o = captured_q;
  assign wr_data_o  = '{index: index_q, valid: valid_q, sample : sample_q};

  // DROP COUNTER
  // Kept in Gray code so that the core can sample it through a plain synchronizer.
  logic [FeCountWidth-1:0] dropped_q;
  logic [FeCountWidth-1:0] dropped_next;
  logic [FeCountWidth-1:0] dropped_gray_q;

  assign dropped_next = dropped_q + 1'b1;

  always_ff @(posedge sample_clk_i or negedge sample_rst_ni) begin
    if (!sample_rst_ni) begin
      dropped_q      <= '0;
      dropped_gray_q <= '0;
    end else if (captured_q && !wr_ready_i) begin
      dropped_q      <= dropped_next;
      dropped_gray_q <= dropped_next ^ (dropped_next >> 1);
    end
  end

  assign dropped_gray_o = dropped_gray_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The sample reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  IndexAdvances :
  assert property (@(posedge sample_clk_i) disable iff (!sample_rst_ni)
      captured_q |=> index_q == $past(
      index_q
  ) + 1'b1);

  logic past_valid_q;

  always_ff @(posedge sample_clk_i or negedge sample_rst_ni) begin
    if (!sample_rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  GrayOneBit :
  assert property (@(posedge sample_clk_i) disable iff (!sample_rst_ni)
      past_valid_q && dropped_gray_q != $past(
      dropped_gray_q
  ) |-> $onehot(
      dropped_gray_q ^ $past(dropped_gray_q)
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
