// Read-modify-write of a point stream in a single-port RAM of wide words, one point per cycle.
module nen_acq_rmw
  import nen_pkg::*;
  import nen_acq_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned PointWidth = 40,
    parameter int unsigned WordPoints = 8,  // points per RAM word
    localparam int unsigned Words = CFG.fft_max_points / WordPoints,
    localparam int unsigned LagWidth = acq_max_log2(CFG),
    localparam int unsigned WordAddrWidth = $clog2(Words),
    localparam int unsigned SelWidth = $clog2(WordPoints)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [WordAddrWidth-1:0] last_word_i,     // N / WordPoints - 1
    // point arriving for its stored value
    input  logic                     arrive_i,
    input  logic [     LagWidth-1:0] arrive_index_i,
    output logic [   PointWidth-1:0] old_o,           // stored value, the cycle after the arrival
    // new value of a point, in the arrival order
    input  logic                     store_i,
    input  logic [     LagWidth-1:0] store_index_i,
    input  logic [   PointWidth-1:0] store_data_i
);

  typedef logic [WordPoints-1:0][PointWidth-1:0] word_t;

  logic  [WordAddrWidth-1:0] arrive_word;
  logic  [     SelWidth-1:0] arrive_sel;
  logic  [WordAddrWidth-1:0] store_word;
  logic  [     SelWidth-1:0] store_sel;
  logic                      read;
  logic  [WordAddrWidth-1:0] read_addr;
  logic                      write;
  word_t                     rdata;
  word_t                     wdata;
  word_t                     incoming;
  word_t                     next_q;
  word_t                     current_q;
  word_t                     pending_q;
  logic                      fresh_q;
  logic  [   PointWidth-1:0] old_q;

  assign arrive_word = arrive_index_i[SelWidth+:WordAddrWidth];
  assign arrive_sel = arrive_index_i[SelWidth-1:0];
  assign store_word = store_index_i[SelWidth+:WordAddrWidth];
  assign store_sel = store_index_i[SelWidth-1:0];

  // PREFETCH
  // The last point of a word fetches the next word of the block, so a stream without gaps finds every word
  // in time. The first word of a stream is not fetched, and its first pass must ignore the old values.
  assign read = arrive_i && (&arrive_sel);
  assign read_addr = (arrive_word == last_word_i) ? '0 : arrive_word + 1'b1;
  assign incoming = fresh_q ? rdata : next_q;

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
    if (arrive_i && arrive_sel == '0) begin
      current_q <= incoming;
      old_q <= incoming[0];
    end else if (arrive_i) begin
      old_q <= current_q[arrive_sel];
    end
  end

  assign old_o = old_q;

  // WRITE BACK
  assign write = store_i && (&store_sel);

  always_comb begin
    wdata = pending_q;
    wdata[WordPoints-1] = store_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      pending_q[store_sel] <= store_data_i;
    end
  end

  nen_ram_sp #(
      .WORDS (Words),
      .data_t(word_t)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (read || write),
      .we_i   (write),
      .addr_i (write ? store_word : read_addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ReadWriteApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && write));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
