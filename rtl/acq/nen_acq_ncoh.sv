// Squared magnitudes of the coherent sums added over the groups of a bin in the accumulator RAM.
module nen_acq_ncoh
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic        [ AcqLog2Width-1:0] log2_points_i,
    // coherent sums
    input  logic                            in_valid_i,
    input  logic signed [  AcqCohWidth-1:0] in_re_i,
    input  logic signed [  AcqCohWidth-1:0] in_im_i,
    input  logic        [  AcqLagWidth-1:0] in_index_i,
    input  logic                            in_first_i,     // first group of the bin
    input  logic                            in_last_i,      // last group of the bin
    // sums of the last group
    output logic                            out_valid_o,
    output logic        [AcqPowerWidth-1:0] out_power_o,
    output logic        [  AcqLagWidth-1:0] out_index_o
);

  localparam int unsigned WordPoints = 4;
  localparam int unsigned WordAddrWidth = $clog2(CFG.fft_max_points / WordPoints);
  localparam int unsigned LagWidth = acq_max_log2(CFG);
  localparam int unsigned Half = AcqCohWidth / 2;  // magnitude split for the squares
  localparam int unsigned MagWidth = AcqCohWidth;
  localparam int unsigned PartWidth = 2 * Half;
  localparam int unsigned SquareWidth = 2 * MagWidth;
  localparam int unsigned Stages = 6;

  // Every pipeline stage carries these.
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [AcqLagWidth-1:0] index;
  } tag_t;

  logic [Stages-1:0] valid_q;
  tag_t              tag_q   [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{first: in_first_i, last: in_last_i, index: in_index_i};
    for (int s = 1; s < Stages; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // MAGNITUDES
  logic [MagWidth-1:0] mag_re_q;
  logic [MagWidth-1:0] mag_im_q;

  always_ff @(posedge clk_i) begin
    mag_re_q <= MagWidth'(in_re_i[AcqCohWidth-1] ? -in_re_i : in_re_i);
    mag_im_q <= MagWidth'(in_im_i[AcqCohWidth-1] ? -in_im_i : in_im_i);
  end

  // PARTIAL SQUARES
  // (h 2^10 + l)^2 = h^2 2^20 + 2 h l 2^10 + l^2, so no multiplier is wider than 10 x 10.
  logic [PartWidth-1:0] re_hh_q;
  logic [PartWidth-1:0] re_hl_q;
  logic [PartWidth-1:0] re_ll_q;
  logic [PartWidth-1:0] im_hh_q;
  logic [PartWidth-1:0] im_hl_q;
  logic [PartWidth-1:0] im_ll_q;

  always_ff @(posedge clk_i) begin
    re_hh_q <= PartWidth'(mag_re_q[MagWidth-1:Half]) * PartWidth'(mag_re_q[MagWidth-1:Half]);
    re_hl_q <= PartWidth'(mag_re_q[MagWidth-1:Half]) * PartWidth'(mag_re_q[Half-1:0]);
    re_ll_q <= PartWidth'(mag_re_q[Half-1:0]) * PartWidth'(mag_re_q[Half-1:0]);
    im_hh_q <= PartWidth'(mag_im_q[MagWidth-1:Half]) * PartWidth'(mag_im_q[MagWidth-1:Half]);
    im_hl_q <= PartWidth'(mag_im_q[MagWidth-1:Half]) * PartWidth'(mag_im_q[Half-1:0]);
    im_ll_q <= PartWidth'(mag_im_q[Half-1:0]) * PartWidth'(mag_im_q[Half-1:0]);
  end

  // SQUARES AND POWER
  logic [SquareWidth-1:0] re_square_q;
  logic [SquareWidth-1:0] im_square_q;
  logic [  SquareWidth:0] power_q;

  always_ff @(posedge clk_i) begin
    re_square_q <= (SquareWidth'(re_hh_q) << (2 * Half)) + (SquareWidth'(re_hl_q) << (Half + 1)) +
        SquareWidth'(re_ll_q);
    im_square_q <= (SquareWidth'(im_hh_q) << (2 * Half)) + (SquareWidth'(im_hl_q) << (Half + 1)) +
        SquareWidth'(im_ll_q);
    power_q <= (SquareWidth + 1)'(re_square_q) + (SquareWidth + 1)'(im_square_q);
  end

  // ACCUMULATOR RAM
  // The power arrives at the RAM with its lag, its stored sum follows one cycle later and the new sum is stored
  // one cycle after that. Two cycles is less than the four points of a word, so the write of a word never meets
  // the read at the last point of another, with or without gaps in the stream.
  logic [AcqPowerWidth-1:0] old;
  logic [AcqPowerWidth-1:0] power_next_q;
  logic [  AcqPowerWidth:0] total;
  logic [AcqPowerWidth-1:0] total_q;

  always_ff @(posedge clk_i) begin
    power_next_q <= AcqPowerWidth'(power_q);
    total_q <= AcqPowerWidth'(total);
  end

  assign total = tag_q[4].first ? (AcqPowerWidth + 1)'(power_next_q) :
      (AcqPowerWidth + 1)'(power_next_q) + (AcqPowerWidth + 1)'(old);

  nen_acq_rmw #(
      .CFG       (CFG),
      .PointWidth(AcqPowerWidth),
      .WordPoints(WordPoints)
  ) u_sums (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .last_word_i   (WordAddrWidth'(((32'd1 << log2_points_i) - 1) >> $clog2(WordPoints))),
      .arrive_i      (valid_q[3]),
      .arrive_index_i(LagWidth'(tag_q[3].index)),
      .old_o         (old),
      .store_i       (valid_q[5] && !tag_q[5].last),
      .store_index_i (LagWidth'(tag_q[5].index)),
      .store_data_i  (total_q)
  );

  assign out_valid_o = valid_q[5] && tag_q[5].last;
  assign out_power_o = total_q;
  assign out_index_o = tag_q[5].index;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PowerFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[3] |-> power_q[SquareWidth:AcqPowerWidth] == '0);

  AccumulatorNoWrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[4] |-> !total[AcqPowerWidth]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
