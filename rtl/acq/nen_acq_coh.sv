// Coherent sums of the inverse transforms over groups of Ncoh blocks, kept in the coherent-sum RAM.
module nen_acq_coh
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // counters to the first point of a job
    input logic [AcqLog2Width-1:0] log2_points_i,
    input logic [AcqSumCountWidth-1:0] coherent_i,
    input logic [AcqSumCountWidth-1:0] noncoherent_i,
    // inverse transform output
    input logic in_valid_i,
    input logic in_first_i,
    input logic signed [AcqFftWidth-1:0] in_re_i,
    input logic signed [AcqFftWidth-1:0] in_im_i,
    // completed coherent sums
    output logic out_valid_o,
    output logic signed [AcqCohWidth-1:0] out_re_o,
    output logic signed [AcqCohWidth-1:0] out_im_o,
    output logic [AcqLagWidth-1:0] out_index_o,
    output logic out_first_o,  // first group of the bin
    output logic out_last_o  // last group of the bin
);

  localparam int unsigned WordPoints = 8;
  localparam int unsigned WordAddrWidth = $clog2(CFG.fft_max_points / WordPoints);
  localparam int unsigned LagWidth = acq_max_log2(CFG);
  localparam int unsigned PointWidth = 2 * AcqCohWidth;

  // POSITION
  logic [        LagWidth-1:0] index_q;
  logic [AcqSumCountWidth-1:0] block_q;  // within the coherent group
  logic [AcqSumCountWidth-1:0] group_q;  // within the bin
  logic [        LagWidth-1:0] last_index;
  logic                        block_end;

  assign last_index = LagWidth'((32'd1 << log2_points_i) - 1);
  assign block_end  = in_valid_i && (index_q == last_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      block_q <= '0;
      group_q <= '0;
    end else if (start_i) begin
      index_q <= '0;
      block_q <= '0;
      group_q <= '0;
    end else if (in_valid_i) begin
      index_q <= block_end ? '0 : index_q + 1'b1;
      if (block_end) begin
        if (block_q == coherent_i - 1'b1) begin
          block_q <= '0;
          group_q <= (group_q == noncoherent_i - 1'b1) ? '0 : group_q + 1'b1;
        end else begin
          block_q <= block_q + 1'b1;
        end
      end
    end
  end

  // SUM
  logic                          valid_q;
  logic                          first_block_q;
  logic                          last_block_q;
  logic                          first_group_q;
  logic                          last_group_q;
  logic        [   LagWidth-1:0] stage_index_q;
  logic signed [AcqCohWidth-1:0] y_re_q;
  logic signed [AcqCohWidth-1:0] y_im_q;
  logic        [ PointWidth-1:0] old;
  logic signed [  AcqCohWidth:0] sum_re;
  logic signed [  AcqCohWidth:0] sum_im;

  logic                          out_valid_q;
  logic                          store_q;
  logic signed [AcqCohWidth-1:0] out_re_q;
  logic signed [AcqCohWidth-1:0] out_im_q;
  logic        [   LagWidth-1:0] out_index_q;
  logic                          out_first_q;
  logic                          out_last_q;

  nen_acq_rmw #(
      .CFG       (CFG),
      .PointWidth(PointWidth),
      .WordPoints(WordPoints)
  ) u_sums (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .last_word_i   (WordAddrWidth'(last_index >> $clog2(WordPoints))),
      .arrive_i      (in_valid_i),
      .arrive_index_i(index_q),
      .old_o         (old),
      .store_i       (store_q),
      .store_index_i (out_index_q),
      .store_data_i  ({out_im_q, out_re_q})
  );

  assign sum_re = first_block_q ? (AcqCohWidth + 1)'(y_re_q) :
      (AcqCohWidth + 1)'(y_re_q) + (AcqCohWidth + 1)'($signed(
      old[AcqCohWidth-1:0]
  ));
  assign sum_im = first_block_q ? (AcqCohWidth + 1)'(y_im_q) :
      (AcqCohWidth + 1)'(y_im_q) + (AcqCohWidth + 1)'($signed(
      old[PointWidth-1:AcqCohWidth]
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      store_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i && !start_i;
      store_q <= valid_q && !last_block_q;
      out_valid_q <= valid_q && last_block_q;
    end
  end

  always_ff @(posedge clk_i) begin
    first_block_q <= block_q == '0;
    last_block_q <= block_q == coherent_i - 1'b1;
    first_group_q <= group_q == '0;
    last_group_q <= group_q == noncoherent_i - 1'b1;
    stage_index_q <= index_q;
    y_re_q <= AcqCohWidth'(in_re_i);
    y_im_q <= AcqCohWidth'(in_im_i);

    out_re_q <= AcqCohWidth'(sum_re);
    out_im_q <= AcqCohWidth'(sum_im);
    out_index_q <= stage_index_q;
    out_first_q <= first_group_q;
    out_last_q <= last_group_q;
  end

  assign out_valid_o = out_valid_q;
  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;
  assign out_index_o = AcqLagWidth'(out_index_q);
  assign out_first_o = out_first_q;
  assign out_last_o = out_last_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  FirstPointAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !start_i |-> in_first_i == (index_q == '0));

  TransformFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_re_i == AcqFftWidth'($signed(
      AcqCohWidth'(in_re_i)
  )) && in_im_i == AcqFftWidth'($signed(
      AcqCohWidth'(in_im_i)
  )));

  CoherentNoWrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q |-> sum_re[AcqCohWidth] == sum_re[AcqCohWidth-1] &&
                  sum_im[AcqCohWidth] == sum_im[AcqCohWidth-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
