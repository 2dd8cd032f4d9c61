// AGC histograms of the raw input magnitudes with a double-buffered result.
module nen_fe_hist
  import nen_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        in_valid_i,
    input  logic                                        in_rf_valid_i,
    input  logic                                        in_cfg_load_i,
    input  sample_t                                     in_sample_i,    // raw input
    input  logic       [AgcCountWidth-1:0]              window_i,       // staged setting
    output logic       [             15:0]              windows_o,
    output agc_count_t [              1:0][AgcBins-1:0] bins_o
);

  localparam int unsigned BinWidth = $clog2(AgcBins);

  typedef logic [BinWidth-1:0] bin_t;

  // Bins fold x and -x - 1 together, which is the one's complement of a negative input.
  function automatic bin_t bin_of(logic signed [SampleRailWidth-1:0] value);
    return value[SampleRailWidth-1] ? ~value[BinWidth-1:0] : value[BinWidth-1:0];
  endfunction

  // WINDOW
  logic [AgcCountWidth-1:0] window_q;
  logic [AgcCountWidth-1:0] remaining_q;  // entries left in the window
  logic count;
  logic last;
  logic restart;

  assign restart = in_valid_i && in_cfg_load_i;
  assign count = in_valid_i && in_rf_valid_i && (restart ? window_i : window_q) != '0;
  assign last = restart ? (window_i == AgcCountWidth'(1)) : (remaining_q == AgcCountWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q    <= '0;
      remaining_q <= '0;
    end else begin
      if (restart) begin
        window_q    <= window_i;
        remaining_q <= window_i;
      end
      if (count) begin
        remaining_q <= last ? (restart ? window_i : window_q) :
            ((restart ? window_i : remaining_q) - 1'b1);
      end
    end
  end

  // COUNTERS
  bin_t bin[2];
  agc_count_t counts_q[2][AgcBins];
  agc_count_t bank_q[2][AgcBins];
  logic [15:0] windows_q;

  assign bin[0] = bin_of(in_sample_i.i);
  assign bin[1] = bin_of(in_sample_i.q);

  for (genvar r = 0; r < 2; r++) begin : g_rail
    for (genvar b = 0; b < AgcBins; b++) begin : g_bin
      logic hit;
      agc_count_t current;
      assign hit = count && (bin[r] == bin_t'(b));
      assign current = restart ? '0 : counts_q[r][b];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          counts_q[r][b] <= '0;
          bank_q[r][b]   <= '0;
        end else if (count && last) begin
          counts_q[r][b] <= '0;
          bank_q[r][b]   <= current + agc_count_t'(hit);
        end else if (restart || hit) begin
          counts_q[r][b] <= current + agc_count_t'(hit);
        end
      end

      assign bins_o[r][b] = bank_q[r][b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
    end else if (count && last) begin
      windows_q <= windows_q + 1'b1;
    end
  end

  assign windows_o = windows_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  RemainingInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) remaining_q <= window_q);
`endif

endmodule
