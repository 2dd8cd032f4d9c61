// Top-ranked lags of every bin kept as a sorted list, one point per cycle, and drained in rank order.
module nen_acq_sort
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter int unsigned Entries = 6
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // points of the last group, lags in rising order
    input  logic                                in_valid_i,
    input  acq_bin_peak_t                       in_point_i,
    input  logic                                in_last_i,      // last lag of the bin, valid or not
    // list of a finished bin, one entry per cycle from the top
    output logic                                out_valid_o,
    output logic                                out_present_o,
    output logic          [$clog2(Entries)-1:0] out_rank_o,
    output acq_bin_peak_t                       out_entry_o
);

  // Each cell keeps the better of its entry and the arriving point and passes the other on, so the cells stay
  // sorted and a point needs one cycle per cell. The bin end travels down the cells one cycle behind the bin's
  // last point, and each cell hands its entry to the drain as the end passes it.

  // ==========================================================================
  // RANK
  // ==========================================================================
  // The lower lag wins a tie. The 51-bit key is compared as a 19-bit and a 32-bit part side by side.
  localparam int unsigned KeyWidth = AcqPowerWidth + AcqLagWidth;
  localparam int unsigned LowWidth = 32;

  function automatic logic above(acq_bin_peak_t a, acq_bin_peak_t b);
    logic [KeyWidth-1:0] key_a;
    logic [KeyWidth-1:0] key_b;
    logic                high_above;
    logic                high_equal;
    logic                low_above;
    key_a = {a.peak, ~a.phase};
    key_b = {b.peak, ~b.phase};
    high_above = key_a[KeyWidth-1:LowWidth] > key_b[KeyWidth-1:LowWidth];
    high_equal = key_a[KeyWidth-1:LowWidth] == key_b[KeyWidth-1:LowWidth];
    low_above = key_a[LowWidth-1:0] > key_b[LowWidth-1:0];
    return high_above || (high_equal && low_above);
  endfunction

  // ==========================================================================
  // CELLS
  // ==========================================================================
  logic          [Entries-1:0] pass_valid_q;  // point arriving at each cell
  acq_bin_peak_t [Entries-1:0] pass_q;
  logic          [Entries-1:0] end_q;  // bin end reaches the cell
  logic                        last_q;
  logic          [Entries-1:0] held_valid_q;
  acq_bin_peak_t [Entries-1:0] held_q;
  logic          [Entries-1:0] take;
  logic          [Entries-1:0] next_valid;
  acq_bin_peak_t [Entries-1:0] next;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      take[i] = pass_valid_q[i] && (!held_valid_q[i] || above(pass_q[i], held_q[i]));
      if (end_q[i]) begin
        next_valid[i] = 1'b0;
        next[i] = pass_q[i];
      end else if (take[i]) begin
        next_valid[i] = held_valid_q[i];
        next[i] = held_q[i];
      end else begin
        next_valid[i] = pass_valid_q[i];
        next[i] = pass_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= '0;
      end_q <= '0;
      last_q <= 1'b0;
      held_valid_q <= '0;
    end else if (clear_i) begin
      pass_valid_q <= '0;
      end_q <= '0;
      last_q <= 1'b0;
      held_valid_q <= '0;
    end else begin
      pass_valid_q <= {next_valid[Entries-2:0], in_valid_i};
      last_q <= in_last_i;
      end_q <= {end_q[Entries-2:0], last_q};
      for (int i = 0; i < Entries; i++) begin
        if (end_q[i]) begin
          held_valid_q[i] <= pass_valid_q[i];
        end else if (take[i]) begin
          held_valid_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pass_q <= {next[Entries-2:0], in_point_i};
    for (int i = 0; i < Entries; i++) begin
      if (end_q[i] || take[i]) begin
        held_q[i] <= pass_q[i];
      end
    end
  end

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  // At most one cell sees the bin end in a cycle, so the drain is an AND-OR of the cells.
  logic                                drain_valid_q;
  logic                                drain_present_q;
  logic          [$clog2(Entries)-1:0] drain_rank_q;
  acq_bin_peak_t                       drain_entry_q;
  logic                                drain_present;
  logic          [$clog2(Entries)-1:0] drain_rank;
  acq_bin_peak_t                       drain_entry;

  always_comb begin
    drain_present = 1'b0;
    drain_rank = '0;
    drain_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      drain_present |= end_q[i] && held_valid_q[i];
      drain_rank |= end_q[i] ? ($clog2(Entries))'(i) : '0;
      drain_entry |= end_q[i] ? held_q[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
    end else if (clear_i) begin
      drain_valid_q <= 1'b0;
    end else begin
      drain_valid_q <= |end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    drain_present_q <= drain_present;
    drain_rank_q <= drain_rank;
    drain_entry_q <= drain_entry;
  end

  assign out_valid_o = drain_valid_q;
  assign out_present_o = drain_present_q;
  assign out_rank_o = drain_rank_q;
  assign out_entry_o = drain_entry_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  OneEndAtATime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({end_q, last_q}));

  for (genvar i = 0; i < Entries; i++) begin : gen_passed
    PassedBelowHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !end_q[i] && next_valid[i] |-> above(
        take[i] ? pass_q[i] : held_q[i], next[i]
    ));
  end

  // Cells i and j hold the same bin unless the bin end lies between them.
  for (genvar i = 0; i < Entries - 1; i++) begin : gen_sorted
    ListSorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !end_q[i+1] && held_valid_q[i+1] |-> held_valid_q[i] && above(
        held_q[i], held_q[i+1]
    ));

    for (genvar j = i + 1; j < Entries; j++) begin : gen_distinct
      ListNoDuplicateLag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          end_q[j:i+1] == '0 && held_valid_q[i] && held_valid_q[j] |-> held_q[i].phase != held_q[j].phase);
    end
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
