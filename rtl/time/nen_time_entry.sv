// Time base at which each band's epoch sample leaves its front end, and the skew between the two bands.
module nen_time_entry
  import nen_pkg::*;
#(
    localparam int unsigned Bands = MaxBands
) (
    input logic clk_i,
    input logic rst_ni,
    input time_t time_i,
    input logic load_i,  // epoch commit strobe
    input epoch_sched_t epoch_i,
    input logic [EpochPeriodWidth-1:0] period_i,  // shadow period, taken at the commit
    input logic [Bands-1:0] sample_valid_i,
    input fe_sample_t [Bands-1:0] sample_i,
    output epoch_entry_t [Bands-1:0] entry_o,
    output epoch_skew_t skew_o
);

  localparam int unsigned SegWidth = 32;

  typedef logic [SegWidth-1:0] seg_t;

  // LOAD
  // The watches start from the first epoch the schedule presents after a commit.
  logic pending_q;
  logic load;
  logic [EpochPeriodWidth-1:0] period_q;

  assign load = pending_q && epoch_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      period_q  <= '0;
    end else if (load_i) begin
      pending_q <= 1'b1;
      period_q  <= period_i;
    end else if (load) begin
      pending_q <= 1'b0;
    end
  end

  // WATCH PER BAND
  logic [Bands-1:0] hit;
  logic [Bands-1:0][EpochNumberWidth-1:0] number_q;

  for (genvar b = 0; b < Bands; b++) begin : g_band
    logic armed_q;
    logic step_q;  // high half of the next index under way
    logic carry_q;
    sample_index_t index_q;
    logic [SegWidth:0] low_sum;

    assign hit[b]  = armed_q && !step_q && sample_valid_i[b] && (sample_i[b].index == index_q);
    assign low_sum = {1'b0, index_q[SegWidth-1:0]} + {1'b0, seg_t'(period_q)};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q <= 1'b0;
        step_q <= 1'b0;
        carry_q <= 1'b0;
        index_q <= '0;
        number_q[b] <= '0;
      end else if (load_i) begin
        armed_q <= 1'b0;
        step_q  <= 1'b0;
      end else if (load) begin
        armed_q <= 1'b1;
        step_q <= 1'b0;
        index_q <= (b == 0) ? epoch_i.band0_index : epoch_i.band1_index;
        number_q[b] <= epoch_i.number;
      end else if (hit[b]) begin
        step_q <= 1'b1;
        carry_q <= low_sum[SegWidth];
        index_q[SegWidth-1:0] <= low_sum[SegWidth-1:0];
        number_q[b] <= number_q[b] + 1'b1;
      end else if (step_q) begin
        step_q <= 1'b0;
        index_q[2*SegWidth-1:SegWidth] <= index_q[2*SegWidth-1:SegWidth] +
            {{(SegWidth - 1) {1'b0}}, carry_q};
      end
    end

    // ENTRY STROBE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_o[b] <= '0;
      end else begin
        entry_o[b].valid <= hit[b] && !load_i;
        if (hit[b]) begin
          entry_o[b].number  <= number_q[b];
          entry_o[b].at      <= time_i;
          entry_o[b].damaged <= sample_i[b].gap || sample_i[b].overflow;
        end
      end
    end
  end

  // SKEW
  // The latest entry of each band is kept. When both hold the same epoch the band-1 time minus the band-0
  // time is formed in two 32-bit steps.
  logic [Bands-1:0] last_known_q;
  logic [EpochNumberWidth-1:0] last_number_q[Bands];
  time_t last_at_q[Bands];
  logic [EpochNumberWidth-1:0] now_number[Bands];
  time_t now_at[Bands];
  logic [Bands-1:0] now_known;
  logic skew_go;
  logic skew_low_q;
  logic borrow_q;
  seg_t low_diff_q;
  seg_t high_band0_q;
  seg_t high_band1_q;
  logic [EpochNumberWidth-1:0] skew_number_q;
  logic [SegWidth:0] low_diff;

  always_comb begin
    for (int b = 0; b < Bands; b++) begin
      now_number[b] = hit[b] ? number_q[b] : last_number_q[b];
      now_at[b] = hit[b] ? time_i : last_at_q[b];
      now_known[b] = hit[b] || last_known_q[b];
    end
  end

  assign skew_go  = (hit != '0) && !load_i && (now_known == '1) && (now_number[0] == now_number[1]);
  assign low_diff = {1'b0, now_at[1][SegWidth-1:0]} - {1'b0, now_at[0][SegWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_known_q <= '0;
      skew_low_q <= 1'b0;
      skew_o <= '0;
    end else begin
      if (load_i) begin
        last_known_q <= '0;
      end else begin
        last_known_q <= last_known_q | hit;
      end
      skew_low_q   <= skew_go;
      skew_o.valid <= skew_low_q;
      if (skew_low_q) begin
        skew_o.number <= skew_number_q;
        skew_o.skew <= {
          high_band1_q - high_band0_q - {{(SegWidth - 1) {1'b0}}, borrow_q}, low_diff_q
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Bands; b++) begin
      if (hit[b]) begin
        last_number_q[b] <= number_q[b];
        last_at_q[b] <= time_i;
      end
    end
    if (skew_go) begin
      skew_number_q <= now_number[0];
      low_diff_q <= low_diff[SegWidth-1:0];
      borrow_q <= low_diff[SegWidth];
      high_band0_q <= now_at[0][2*SegWidth-1:SegWidth];
      high_band1_q <= now_at[1][2*SegWidth-1:SegWidth];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < Bands; b++) begin : g_band_sva
    EntriesInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hit[b] && !load_i && !load |=> number_q[b] == $past(
        number_q[b]
    ) + 1'b1);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
