// Code spectrum store and the product of every data spectrum point with the stored code spectrum.
module nen_acq_spec
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,        // position to 0, code spectrum follows
    input  logic                           data_start_i,   // position to 0, data spectra follow
    input  logic                           code_i,         // forward output is the code spectrum
    input  logic        [AcqLog2Width-1:0] log2_points_i,
    // forward transform output
    input  logic                           in_valid_i,
    input  logic                           in_first_i,
    input  logic signed [ AcqFftWidth-1:0] in_re_i,
    input  logic signed [ AcqFftWidth-1:0] in_im_i,
    output logic                           busy_o,         // code words or products on their way
    // products
    output logic                           out_valid_o,
    output logic signed [ AcqFftWidth-1:0] out_re_o,
    output logic signed [ AcqFftWidth-1:0] out_im_o
);

  localparam int unsigned WordPoints = 8;
  localparam int unsigned Words = CFG.fft_max_points / WordPoints;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned LagWidth = acq_max_log2(CFG);
  localparam int unsigned SelWidth = $clog2(WordPoints);
  localparam int unsigned PieceWidth = 12;  // low part of a data rail
  localparam int unsigned PartWidth = PieceWidth + 1 + AcqSpecWidth;
  localparam int unsigned ProductWidth = AcqFftWidth + AcqSpecWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned ProductShift = 17;
  localparam logic signed [AcqFftWidth-1:0] CodeBound = 36638;

  typedef struct packed {
    logic signed [AcqSpecWidth-1:0] im;
    logic signed [AcqSpecWidth-1:0] re;
  } spec_t;

  typedef spec_t [WordPoints-1:0] word_t;

  // POSITION
  logic [     LagWidth-1:0] position_q;
  logic [     LagWidth-1:0] last_position;
  logic [WordAddrWidth-1:0] word;
  logic [WordAddrWidth-1:0] last_word;
  logic [     SelWidth-1:0] sel;

  assign last_position = LagWidth'((32'd1 << log2_points_i) - 1);
  assign last_word = last_position[SelWidth+:WordAddrWidth];
  assign word = position_q[SelWidth+:WordAddrWidth];
  assign sel = position_q[SelWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (start_i || data_start_i) begin
      position_q <= '0;
    end else if (in_valid_i) begin
      position_q <= (position_q == last_position) ? '0 : position_q + 1'b1;
    end
  end

  // ==========================================================================
  // CODE SPECTRUM
  // ==========================================================================
  logic                          code_valid_q;
  logic        [   LagWidth-1:0] code_position_q;
  logic signed [AcqFftWidth-1:0] code_re_q;
  logic signed [AcqFftWidth-1:0] code_im_q;
  word_t                         pack_q;
  word_t                         code_word;
  spec_t                         scaled;

  function automatic logic signed [AcqSpecWidth-1:0] saturate(logic signed [AcqFftWidth-1:0] value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return 16'sh8000;
    return value[AcqSpecWidth-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
    end else begin
      code_valid_q <= in_valid_i && code_i;
    end
  end

  // C of the scaled replica, saturated
  always_ff @(posedge clk_i) begin
    code_position_q <= position_q;
    code_re_q <= in_re_i;
    code_im_q <= in_im_i;
  end

  assign scaled = '{re: saturate(code_re_q), im: saturate(code_im_q)};

  always_ff @(posedge clk_i) begin
    if (code_valid_q) begin
      pack_q[code_position_q[SelWidth-1:0]] <= scaled;
    end
  end

  always_comb begin
    code_word = pack_q;
    code_word[WordPoints-1] = scaled;
  end

  // ==========================================================================
  // SPECTRUM RAM
  // ==========================================================================
  logic code_write;
  logic read;
  logic [WordAddrWidth-1:0] read_addr;
  word_t rdata;
  word_t next_q;
  word_t current_q;
  logic fresh_q;
  spec_t spec_q;

  // A data stream fetches word 0 at its start and each later word at the first point of the word before.
  assign code_write = code_valid_q && (&code_position_q[SelWidth-1:0]);
  assign read = data_start_i || (in_valid_i && !code_i && sel == '0);
  assign read_addr = data_start_i ? '0 : (word == last_word) ? '0 : word + 1'b1;

  nen_ram_sp #(
      .WORDS (Words),
      .data_t(word_t)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (code_write || read),
      .we_i   (code_write),
      .addr_i (code_write ? code_position_q[SelWidth+:WordAddrWidth] : read_addr),
      .wdata_i(code_word),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      next_q <= rdata;
    end
    if (in_valid_i && sel == '0) begin
      current_q <= fresh_q ? rdata : next_q;
      spec_q <= fresh_q ? rdata[0] : next_q[0];
    end else begin
      spec_q <= current_q[sel];
    end
  end

  // ==========================================================================
  // PRODUCT
  // ==========================================================================
  // W * conj(Cs) with each data rail split at bit 12, so no multiplier is wider than 13 x 16.
  logic [3:0] product_valid_q;
  logic signed [AcqFftWidth-1:0] w_re_q;
  logic signed [AcqFftWidth-1:0] w_im_q;
  logic signed [PartWidth-1:0] rr_high_q, rr_low_q, ii_high_q, ii_low_q;
  logic signed [PartWidth-1:0] ir_high_q, ir_low_q, ri_high_q, ri_low_q;
  logic signed [ProductWidth-1:0] rr_q, ii_q, ir_q, ri_q;
  logic signed [SumWidth-1:0] re_sum;
  logic signed [SumWidth-1:0] im_sum;
  logic signed [AcqFftWidth-1:0] out_re_q;
  logic signed [AcqFftWidth-1:0] out_im_q;

  function automatic logic signed [PartWidth-1:0] high(
      logic signed [AcqFftWidth-PieceWidth-1:0] value, logic signed [AcqSpecWidth-1:0] factor);
    return PartWidth'(value) * PartWidth'(factor);
  endfunction

  function automatic logic signed [PartWidth-1:0] low(logic [PieceWidth-1:0] value,
                                                      logic signed [AcqSpecWidth-1:0] factor);
    return PartWidth'($signed({1'b0, value})) * PartWidth'(factor);
  endfunction

  function automatic logic signed [ProductWidth-1:0] join_parts(
      logic signed [PartWidth-1:0] high_part, logic signed [PartWidth-1:0] low_part);
    return (ProductWidth'(high_part) <<< PieceWidth) + ProductWidth'(low_part);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= '0;
    end else begin
      product_valid_q <= {product_valid_q[2:0], in_valid_i && !code_i};
    end
  end

  assign re_sum = SumWidth'(rr_q) + SumWidth'(ii_q) + SumWidth'(1 << (ProductShift - 1));
  assign im_sum = SumWidth'(ir_q) - SumWidth'(ri_q) + SumWidth'(1 << (ProductShift - 1));

  always_ff @(posedge clk_i) begin
    w_re_q <= in_re_i;
    w_im_q <= in_im_i;

    rr_high_q <= high(w_re_q[AcqFftWidth-1:PieceWidth], spec_q.re);
    rr_low_q <= low(w_re_q[PieceWidth-1:0], spec_q.re);
    ii_high_q <= high(w_im_q[AcqFftWidth-1:PieceWidth], spec_q.im);
    ii_low_q <= low(w_im_q[PieceWidth-1:0], spec_q.im);
    ir_high_q <= high(w_im_q[AcqFftWidth-1:PieceWidth], spec_q.re);
    ir_low_q <= low(w_im_q[PieceWidth-1:0], spec_q.re);
    ri_high_q <= high(w_re_q[AcqFftWidth-1:PieceWidth], spec_q.im);
    ri_low_q <= low(w_re_q[PieceWidth-1:0], spec_q.im);

    rr_q <= join_parts(rr_high_q, rr_low_q);
    ii_q <= join_parts(ii_high_q, ii_low_q);
    ir_q <= join_parts(ir_high_q, ir_low_q);
    ri_q <= join_parts(ri_high_q, ri_low_q);

    out_re_q <= AcqFftWidth'(re_sum >>> ProductShift);
    out_im_q <= AcqFftWidth'(im_sum >>> ProductShift);
  end

  assign out_valid_o = product_valid_q[3];
  assign busy_o = code_valid_q || (product_valid_q != '0);
  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  WriteOnlyInCode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_write |-> !read);

  FirstPointAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_first_i == (position_q == '0));

  DataStartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_start_i |-> !in_valid_i);

  // Every rail of the scaled replica's transform stays within the bound of the chapter, section Code spectrum.
  CodeSpectrumBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_valid_q |-> code_re_q < CodeBound && code_re_q > -CodeBound &&
                       code_im_q < CodeBound && code_im_q > -CodeBound);

  ProductFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid_q[2] |-> (re_sum >>> ProductShift) == SumWidth'(AcqFftWidth'(re_sum >>> ProductShift)) &&
                             (im_sum >>> ProductShift) == SumWidth'(AcqFftWidth'(im_sum >>> ProductShift)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
