// Loop engine input: dump normalization to 16 bits and the queue of dumps waiting for issue.
module nen_loop_input
  import nen_pkg::*;
  import nen_loop_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type dump_t = nen_pkg::dump_t,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   init_i,        // state RAM still being cleared
    input  logic   dump_valid_i,
    output logic   dump_ready_o,
    input  dump_t  dump_i,
    input  logic   issue_i,
    output logic   head_valid_o,
    output entry_t head_o
);

  localparam int unsigned OccupancyWidth = $clog2(Channels + 1);

  logic accept;
  logic [OccupancyWidth-1:0] occupancy_q;
  logic [2:0] norm_valid_q;
  header_t header_q[3];
  logic [5:0][AccWidth-1:0] raw_values;
  logic [5:0][ValueWidth-1:0] norm_values;
  entry_t push_entry;

  assign dump_ready_o = !init_i && (occupancy_q < OccupancyWidth'(Channels));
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
      if (accept && !issue_i) begin
        occupancy_q <= occupancy_q + 1'b1;
      end else if (issue_i && !accept) begin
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
      .head_valid_o(head_valid_o),
      .head_o      (head_o),
      .pop_i       (issue_i)
  );

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================

`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OccupancyBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OccupancyWidth'(Channels));

  NoAcceptDuringInit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !accept);

  ChannelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> 32'(dump_i.channel) < Channels);

  DumpHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(
      dump_i
  ));

  IssueFromHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> head_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
