// Peak and in-bin second peak of every bin, the best bin and the noise sum, taken while the last group of each bin
// streams out.
module nen_acq_peak
  import nen_pkg::*;
  import nen_acq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic           [ AcqLog2Width-1:0] log2_points_i,
    input  logic                               half_i,
    input  logic           [  AcqBinWidth-1:0] bins_i,
    // non-coherent sums of the last group
    input  logic                               in_valid_i,
    input  logic           [AcqPowerWidth-1:0] in_power_i,
    input  logic           [  AcqLagWidth-1:0] in_index_i,
    // results
    output logic                               done_o,         // every bin is in
    output acq_bin_peak_t                      best_o,
    output logic           [  AcqBinWidth-1:0] best_bin_o,
    output logic           [AcqNoiseWidth-1:0] noise_o,
    // bin table, data in the cycle after the read
    input  logic                               read_i,
    input  logic           [  AcqBinWidth-1:0] read_bin_i,
    output acq_bin_entry_t                     read_entry_o
);

  localparam int unsigned RankWidth = $clog2(AcqListEntries);
  localparam int unsigned DistanceWidth = AcqLagWidth + 1;
  localparam int unsigned TableAddrWidth = $clog2(AcqMaxBins);

  // LAGS
  logic [AcqLagWidth-1:0] last_index;
  logic [  AcqLagWidth:0] lags;
  logic                   counted;

  assign last_index = AcqLagWidth'((32'd1 << log2_points_i) - 1);
  assign lags = (AcqLagWidth + 1)'(32'd1 << log2_points_i) >> half_i;
  assign counted = in_valid_i && ({1'b0, in_index_i} < lags);

  // ==========================================================================
  // SORTED LIST
  // ==========================================================================
  logic                          list_valid;
  logic                          list_present;
  logic          [RankWidth-1:0] list_rank;
  acq_bin_peak_t                 list_entry;

  nen_acq_sort #(
      .Entries(AcqListEntries)
  ) u_sort (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start_i),
      .in_valid_i   (counted),
      .in_point_i   ('{peak: in_power_i, phase: in_index_i}),
      .in_last_i    (in_valid_i && (in_index_i == last_index)),
      .out_valid_o  (list_valid),
      .out_present_o(list_present),
      .out_rank_o   (list_rank),
      .out_entry_o  (list_entry)
  );

  // ==========================================================================
  // SECOND PEAK OF THE BIN
  // ==========================================================================
  // The list drains from the top. Two stages follow the top's successors: distance to the top, then the
  // neighbourhood test, and the first entry outside the neighbourhood is kept.
  acq_bin_peak_t                     top_q;
  logic                              candidate_valid_q;
  logic                              candidate_last_q;
  acq_bin_peak_t                     candidate_q;
  logic          [DistanceWidth-1:0] distance_q;
  logic signed   [DistanceWidth-1:0] difference;
  logic          [DistanceWidth-1:0] distance;
  logic          [DistanceWidth-1:0] points;
  logic          [DistanceWidth-1:0] wrapped;
  logic                              far;
  logic                              second_valid_q;
  acq_bin_peak_t                     second_q;
  logic                              finish_q;  // the bin's peak and second are complete

  assign difference = $signed({1'b0, list_entry.phase}) - $signed({1'b0, top_q.phase});
  assign distance = difference[DistanceWidth-1] ? DistanceWidth'(-difference) : DistanceWidth'(difference);
  assign points = DistanceWidth'(32'd1 << log2_points_i);
  assign wrapped = points - distance_q;
  assign far = (distance_q > DistanceWidth'(AcqNearLags)) && (half_i || (wrapped > DistanceWidth'(AcqNearLags)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_last_q <= 1'b0;
      second_valid_q <= 1'b0;
      finish_q <= 1'b0;
    end else if (start_i) begin
      candidate_valid_q <= 1'b0;
      candidate_last_q <= 1'b0;
      second_valid_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      candidate_valid_q <= list_valid && list_present && (list_rank != '0);
      candidate_last_q <= list_valid && (32'(list_rank) == AcqListEntries - 1);
      finish_q <= candidate_last_q;
      if (list_valid && list_rank == '0) begin
        second_valid_q <= 1'b0;
      end else if (candidate_valid_q && far && !second_valid_q) begin
        second_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_valid && list_rank == '0) begin
      top_q <= list_entry;
    end
    candidate_q <= list_entry;
    distance_q  <= distance;
    if (list_valid && list_rank == '0) begin
      second_q <= '0;
    end else if (candidate_valid_q && far && !second_valid_q) begin
      second_q <= candidate_q;
    end
  end

  // ==========================================================================
  // BEST BIN AND NOISE
  // ==========================================================================
  logic                              done_q;
  logic          [  AcqBinWidth-1:0] bin_q;
  logic          [AcqNoiseWidth-1:0] noise_q;
  acq_bin_peak_t                     best_q;
  logic          [  AcqBinWidth-1:0] best_bin_q;
  logic                              top_above_q;

  // The top is held for two cycles before the bin finishes, so its comparison with the best takes a stage of its
  // own.
  always_ff @(posedge clk_i) begin
    top_above_q <= top_q.peak > best_q.peak;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q <= '0;
      noise_q <= '0;
      done_q <= 1'b0;
      best_q <= '0;
      best_bin_q <= '0;
    end else if (start_i) begin
      bin_q <= '0;
      noise_q <= '0;
      done_q <= 1'b0;
      best_q <= '0;
      best_bin_q <= '0;
    end else begin
      if (counted) begin
        noise_q <= noise_q + AcqNoiseWidth'(in_power_i);
      end

      // lowest bin wins a tie
      if (finish_q) begin
        if (bin_q == '0 || top_above_q) begin
          best_q <= top_q;
          best_bin_q <= bin_q;
        end
        bin_q <= bin_q + 1'b1;
        if (bin_q == bins_i - 1'b1) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // BIN TABLE
  // ==========================================================================
  acq_bin_entry_t table_entry;

  assign table_entry = '{top: top_q, second_valid: second_valid_q, second: second_q};

  nen_ram_1r1w #(
      .WORDS (AcqMaxBins),
      .data_t(acq_bin_entry_t)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (finish_q),
      .waddr_i(bin_q[TableAddrWidth-1:0]),
      .wdata_i(table_entry),
      .re_i   (read_i),
      .raddr_i(read_bin_i[TableAddrWidth-1:0]),
      .rdata_o(read_entry_o)
  );

  assign done_o = done_q;
  assign best_o = best_q;
  assign best_bin_o = best_bin_q;
  assign noise_o = noise_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  BinsInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_q |-> bin_q < bins_i);

  NoPointsAfterLastBin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !in_valid_i);

  NoiseNoWrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      counted |-> noise_q + AcqNoiseWidth'(in_power_i) >= noise_q);

  TopPresent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_valid && list_rank == '0 |-> list_present);

  SecondBelowTop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_valid_q |-> candidate_q.peak <= top_q.peak && candidate_q.phase != top_q.phase);

  // Every legal job has at least 512 valid lags in a bin. The list then holds six lags, and at most four besides
  // the top lie in its neighbourhood, so a bin without a second peak cannot occur.
  TopHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_q |-> $stable(
      top_q
  ) && $stable(
      best_q
  ));

  SecondFound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_q |-> second_valid_q);

  // A read in the cycle of a write to its word would return the old entry. Reads come only once every bin of the
  // job is written, so that case never arises.
  TableReadAfterLastBin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i |-> done_q && !finish_q && read_bin_i < bin_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
