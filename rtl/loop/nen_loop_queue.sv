// Dump queue of the loop engine, a RAM with a head register in front.
module nen_loop_queue #(
    parameter type entry_t = logic [113:0],
    parameter int unsigned DEPTH = 72,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_i,
    input  entry_t push_data_i,
    output logic   head_valid_o,
    output entry_t head_o,
    input  logic   pop_i          // never in two consecutive cycles
);

  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(DEPTH - 1);

  logic [AddrWidth-1:0] write_addr_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic [CountWidth-1:0] stored_q;  // in the RAM and not yet read
  logic read_pending_q;
  logic head_valid_q;
  entry_t head_q;
  entry_t read_data;
  logic head_free;
  logic read;
  logic bypass;
  logic write;

  assign head_free = !head_valid_q || pop_i;
  assign read = head_free && !read_pending_q && (stored_q != '0);
  assign bypass = push_i && head_free && !read_pending_q && (stored_q == '0);
  assign write = push_i && !bypass;
  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  // STORAGE
  nen_ram_1r1w #(
      .WORDS (DEPTH),
      .data_t(entry_t)
  ) u_storage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr_q),
      .wdata_i(push_data_i),
      .re_i   (read),
      .raddr_i(read_addr_q),
      .rdata_o(read_data)
  );

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (write) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
      end
      if (write && !read) begin
        stored_q <= stored_q + 1'b1;
      end else if (read && !write) begin
        stored_q <= stored_q - 1'b1;
      end
      read_pending_q <= read;
    end
  end

  // HEAD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (read_pending_q || bypass) begin
      head_valid_q <= 1'b1;
    end else if (pop_i) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      head_q <= read_data;
    end else if (bypass) begin
      head_q <= push_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PopHasHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q);

  PopsApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |=> !pop_i);

  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> stored_q < CountWidth'(DEPTH));

  PendingReadLands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> !head_valid_q);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
