// Prefetch queue of memory-code words for one chip sequence.
module nen_code_words #(
    parameter int unsigned Depth = 2,
    localparam int unsigned WordWidth = 64,
    localparam int unsigned WordIndexWidth = nen_pkg::CodeChipWidth - $clog2(WordWidth),
    localparam int unsigned AddrWidth = nen_pkg::CodeRamAddrWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic [     AddrWidth-1:0] base_i,
    input  logic [WordIndexWidth-1:0] first_i,       // word of the first chip
    input  logic [WordIndexWidth-1:0] last_i,        // word of the last chip of a period
    input  logic                      stop_i,
    input  logic                      pop_i,
    output logic                      head_valid_o,
    output logic [     WordWidth-1:0] head_o,
    output logic                      want_o,        // a read may be placed
    output logic                      empty_o,       // no word held or on its way
    output logic [     AddrWidth-1:0] addr_o,
    input  logic                      issue_i,       // read placed on the RAM port
    input  logic                      fill_i,        // read data for this queue
    input  logic [     WordWidth-1:0] data_i,
    output logic                      busy_o         // reads outstanding
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                      active_q;
  logic [     AddrWidth-1:0] base_q;
  logic [WordIndexWidth-1:0] index_q;
  logic [WordIndexWidth-1:0] last_q;
  logic [    CountWidth-1:0] held_q;
  logic [    CountWidth-1:0] pending_q;
  logic [     WordWidth-1:0] word_q    [Depth];
  logic                      push;
  logic [    CountWidth-1:0] push_slot;

  // CREDITS
  assign want_o = active_q && ({1'b0, held_q} + {1'b0, pending_q} < (CountWidth + 1)'(Depth));
  assign addr_o = base_q + AddrWidth'(index_q);
  assign busy_o = pending_q != '0;
  assign empty_o = (held_q == '0) && (pending_q == '0);
  assign push = fill_i && active_q;
  assign push_slot = held_q - CountWidth'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      base_q   <= '0;
      index_q  <= '0;
      last_q   <= '0;
      held_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      base_q   <= base_i;
      index_q  <= first_i;
      last_q   <= last_i;
      held_q   <= '0;
    end else if (stop_i) begin
      active_q <= 1'b0;
      held_q   <= '0;
    end else begin
      if (issue_i) begin
        index_q <= (index_q == last_q) ? '0 : index_q + 1'b1;
      end
      held_q <= held_q + CountWidth'(push) - CountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + CountWidth'(issue_i) - CountWidth'(fill_i);
    end
  end

  // WORD QUEUE
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push && CountWidth'(i) == push_slot) begin
        word_q[i] <= data_i;
      end else if (pop_i && i < Depth - 1) begin
        word_q[i] <= word_q[(i+1)%Depth];
      end
    end
  end

  assign head_valid_o = held_q != '0;
  assign head_o = word_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PopHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> held_q != '0);

  IssueWanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> want_o);

  FillPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i |-> pending_q != '0);

  StartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o && !stop_i);

  HeldBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, held_q} + {1'b0, pending_q} <= (CountWidth + 1)'(Depth));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
