// Single-clock FIFO with valid and ready on both sides.
module nen_fifo_sync #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(DEPTH - 1);

  data_t storage_q[DEPTH];
  logic [AddrWidth-1:0] wr_addr_q;
  logic [AddrWidth-1:0] rd_addr_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountWidth'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = storage_q[rd_addr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      count_q   <= '0;
    end else begin
      if (push) begin
        wr_addr_q <= (wr_addr_q == LastAddr) ? '0 : wr_addr_q + 1'b1;
      end
      if (pop) begin
        rd_addr_q <= (rd_addr_q == LastAddr) ? '0 : rd_addr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[wr_addr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  PointersAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0 || count_q == CountWidth'(DEPTH)) |-> wr_addr_q == rd_addr_q);

  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
