// Dual-clock FIFO with Gray-coded pointers and a reset that clears both sides.
module nen_fifo_async #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 8
) (
    // Write side
    input  logic  wr_clk_i,
    input  logic  wr_rst_ni,
    input  logic  wr_valid_i,
    output logic  wr_ready_o,
    input  data_t wr_data_i,
    output logic  wr_in_reset_o, // either side in reset, writes refused

    // Read side
    input  logic  rd_clk_i,
    input  logic  rd_rst_ni,
    output logic  rd_valid_o,
    input  logic  rd_ready_i,
    output data_t rd_data_o,
    output logic  rd_in_reset_o  // either side in reset, FIFO flushed
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PtrWidth = AddrWidth + 1;
  localparam logic [PtrWidth-1:0] FullMask = PtrWidth'(3) << (AddrWidth - 1);

  typedef logic [PtrWidth-1:0] pointer_t;

  function automatic pointer_t binary_to_gray(pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  // RESETS
  // A reset of either side resets both. Each side sees it asserted at once and
  // released on its own clock, and the write side stays closed until the read
  // side has left reset.
  logic both_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;
  logic rd_open_q;
  logic rd_open_sync;
  logic wr_open;

  assign both_rst_n = wr_rst_ni & rd_rst_ni;

  nen_reset_sync u_wr_reset_sync (
      .clk_i (wr_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(wr_rst_n)
  );

  nen_reset_sync u_rd_reset_sync (
      .clk_i (rd_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(rd_rst_n)
  );

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_open_q <= 1'b0;
    end else begin
      rd_open_q <= 1'b1;
    end
  end

  nen_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rd_open_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .data_i(rd_open_q),
      .data_o(rd_open_sync)
  );

  assign wr_open = wr_rst_n & rd_open_sync;
  assign wr_in_reset_o = !wr_open;
  assign rd_in_reset_o = !rd_rst_n;

  // STORAGE
  data_t storage_q[DEPTH];

  // WRITE SIDE
  pointer_t wr_ptr_q;
  pointer_t wr_gray_q;
  pointer_t wr_ptr_next;
  pointer_t rd_gray_sync;
  pointer_t rd_ptr_q;
  pointer_t rd_gray_q;
  logic full;
  logic push;

  nen_sync #(
      .WIDTH      (PtrWidth),
      .RESET_VALUE('0)
  ) u_rd_gray_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .data_i(rd_gray_q),
      .data_o(rd_gray_sync)
  );

  assign full = (wr_gray_q == (rd_gray_sync ^ FullMask));
  assign wr_ready_o = wr_open && !full;
  assign push = wr_valid_i && wr_ready_o;
  assign wr_ptr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
    end else if (push) begin
      wr_ptr_q  <= wr_ptr_next;
      wr_gray_q <= binary_to_gray(wr_ptr_next);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      storage_q[wr_ptr_q[AddrWidth-1:0]] <= wr_data_i;
    end
  end

  // READ SIDE
  pointer_t rd_ptr_next;
  pointer_t wr_gray_sync;
  logic pop;

  nen_sync #(
      .WIDTH      (PtrWidth),
      .RESET_VALUE('0)
  ) u_wr_gray_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .data_i(wr_gray_q),
      .data_o(wr_gray_sync)
  );

  assign rd_valid_o = (rd_gray_q != wr_gray_sync);
  assign rd_data_o = storage_q[rd_ptr_q[AddrWidth-1:0]];
  assign pop = rd_valid_o && rd_ready_i;
  assign rd_ptr_next = rd_ptr_q + 1'b1;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else if (pop) begin
      rd_ptr_q  <= rd_ptr_next;
      rd_gray_q <= binary_to_gray(rd_ptr_next);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  function automatic pointer_t gray_to_binary(pointer_t gray);
    pointer_t binary;
    binary[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "nen_fifo_async: DEPTH must be a power of two of at least 2");
    end
  end

  logic wr_quiet;
  logic rd_quiet;
  pointer_t wr_level;
  pointer_t rd_level;

  assign wr_quiet = !both_rst_n || !wr_rst_n;
  assign rd_quiet = !both_rst_n || !rd_rst_n;
  assign wr_level = wr_ptr_q - gray_to_binary(rd_gray_sync);
  assign rd_level = gray_to_binary(wr_gray_sync) - rd_ptr_q;

  property gray_one_bit(pointer_t gray);
    $changed(
        gray
    ) |-> $onehot(
        gray ^ $past(gray)
    );
  endproperty

  property output_held(logic valid, logic ready, data_t data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  WriteClosedInReset :
  assert property (@(posedge wr_clk_i) wr_in_reset_o |-> !wr_ready_o);

  WriteGrayOneBit :
  assert property (@(posedge wr_clk_i) disable iff (wr_quiet) gray_one_bit(wr_gray_q));

  WriteLevel :
  assert property (@(posedge wr_clk_i) disable iff (wr_quiet) wr_level <= PtrWidth'(DEPTH));

  ReadGrayOneBit :
  assert property (@(posedge rd_clk_i) disable iff (rd_quiet) gray_one_bit(rd_gray_q));

  ReadLevel :
  assert property (@(posedge rd_clk_i) disable iff (rd_quiet) rd_level <= PtrWidth'(DEPTH));

  ReadHeld :
  assert property (@(posedge rd_clk_i) disable iff (rd_quiet) output_held(
      rd_valid_o, rd_ready_i, rd_data_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
