// Peak of every bin, the best bin and the noise sum, taken while the last group of each bin streams out.
module nen_acq_peak
  import nen_pkg::*;
  import nen_acq_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic          [ AcqLog2Width-1:0] log2_points_i,
    input  logic                              half_i,
    input  logic          [  AcqBinWidth-1:0] bins_i,
    // non-coherent sums of the last group
    input  logic                              in_valid_i,
    input  logic          [AcqPowerWidth-1:0] in_power_i,
    input  logic          [  AcqLagWidth-1:0] in_index_i,
    // results
    output logic                              done_o,         // every bin is in
    output acq_bin_peak_t                     best_o,
    output logic          [  AcqBinWidth-1:0] best_bin_o,
    output logic          [AcqNoiseWidth-1:0] noise_o,
    /* verilator lint_off UNUSEDSIGNAL */  // bins stop at 64
    input  logic          [  AcqBinWidth-1:0] read_bin_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output acq_bin_peak_t                     read_peak_o
);

  // LAGS
  logic [AcqLagWidth-1:0] last_index;
  logic [  AcqLagWidth:0] lags;
  logic                   counted;

  assign last_index = AcqLagWidth'((32'd1 << log2_points_i) - 1);
  assign lags = (AcqLagWidth + 1)'(32'd1 << log2_points_i) >> half_i;
  assign counted = in_valid_i && ({1'b0, in_index_i} < lags);

  // RUNNING PEAK OF THE BIN
  acq_bin_peak_t                     running_q;
  logic                              close_q;  // last point of a bin went in
  logic          [  AcqBinWidth-1:0] bin_q;
  logic          [AcqNoiseWidth-1:0] noise_q;
  logic                              done_q;
  acq_bin_peak_t                     best_q;
  logic          [  AcqBinWidth-1:0] best_bin_q;
  acq_bin_peak_t [   AcqMaxBins-1:0] table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      close_q <= 1'b0;
      bin_q <= '0;
      noise_q <= '0;
      done_q <= 1'b0;
      best_q <= '0;
      best_bin_q <= '0;
    end else if (start_i) begin
      running_q <= '0;
      close_q <= 1'b0;
      bin_q <= '0;
      noise_q <= '0;
      done_q <= 1'b0;
      best_q <= '0;
      best_bin_q <= '0;
    end else begin
      // lag 0 starts the bin, later lags replace it only when larger
      if (in_valid_i && in_index_i == '0) begin
        running_q <= '{peak: in_power_i, phase: '0};
      end else if (counted && in_power_i > running_q.peak) begin
        running_q <= '{peak: in_power_i, phase: in_index_i};
      end
      if (counted) begin
        noise_q <= noise_q + AcqNoiseWidth'(in_power_i);
      end
      close_q <= in_valid_i && (in_index_i == last_index);

      // bin closed, lowest bin wins a tie
      if (close_q) begin
        if (bin_q == '0 || running_q.peak > best_q.peak) begin
          best_q <= running_q;
          best_bin_q <= bin_q;
        end
        bin_q <= bin_q + 1'b1;
        if (bin_q == bins_i - 1'b1) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // The table is read only after the job's last bin, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (close_q) begin
      table_q[bin_q[$clog2(AcqMaxBins)-1:0]] <= running_q;
    end
  end

  assign done_o = done_q;
  assign best_o = best_q;
  assign best_bin_o = best_bin_q;
  assign noise_o = noise_q;
  assign read_peak_o = table_q[read_bin_i[$clog2(AcqMaxBins)-1:0]];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  BinsInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_q |-> bin_q < bins_i);

  NoPointsAfterLastBin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !in_valid_i);

  NoiseNoWrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      counted |-> noise_q + AcqNoiseWidth'(in_power_i) >= noise_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
