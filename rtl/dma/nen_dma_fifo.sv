// First-word-fall-through FIFO kept in a one-read one-write RAM with an output register.
module nen_dma_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 64,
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

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = AddrWidth + 1;

  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] written_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;  // input register, RAM, read in flight and output register
  logic write_q;
  logic [AddrWidth-1:0] write_addr_q;
  data_t write_data_q;
  logic bypass;
  logic bypass_q;
  data_t bypass_data_q;
  logic read_q;
  logic read_enable_q;
  logic out_valid_q;
  data_t out_q;
  data_t ram_rdata;
  logic push;
  logic pop;
  logic read;

  assign in_ready_o = (count_q != CountWidth'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;

  // one read in flight, taken when the output register is free by the time it returns
  assign read = read_enable_q && (!out_valid_q || pop);

  // READ ENABLE
  // The RAM reads the head word in every cycle a read could be taken, whether or not the output
  // register is freed, so its enable comes from a register and not from out_ready_i. Only a taken
  // read moves the read pointer and loads the output register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_enable_q <= 1'b0;
    end else begin
      read_enable_q <= !read && ((wr_ptr_q != rd_ptr_q) || push);
    end
  end

  // INPUT REGISTER
  // A push reaches the RAM one cycle later from a register, because the RAM wrapper loads its
  // macro inputs on the falling edge and the caller's data may come through an arbiter. A read
  // of the word still in the register takes it from there, so the output keeps its latency.
  assign bypass = write_q && (rd_ptr_q == written_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      written_ptr_q <= '0;
      bypass_q <= 1'b0;
    end else begin
      write_q  <= push;
      bypass_q <= read && bypass;
      if (write_q) begin
        written_ptr_q <= written_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      write_addr_q <= wr_ptr_q[AddrWidth-1:0];
      write_data_q <= in_data_i;
    end
    if (read && bypass) begin
      bypass_data_q <= write_data_q;
    end
  end

  nen_ram_1r1w #(
      .WORDS (DEPTH),
      .data_t(data_t)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_q),
      .waddr_i(write_addr_q),
      .wdata_i(write_data_q),
      .re_i   (read_enable_q),
      .raddr_i(rd_ptr_q[AddrWidth-1:0]),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      read_q <= read;
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (read_q) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      out_q <= bypass_q ? bypass_data_q : ram_rdata;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q;
  assign count_o     = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "nen_dma_fifo: DEPTH must be a power of two of at least 2");
    end
  end

  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(DEPTH));

  CountMatchesPointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) == 32'(PtrWidth'(wr_ptr_q - rd_ptr_q)) + 32'(read_q) + 32'(out_valid_q));

  InputRegisterPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PtrWidth'(wr_ptr_q - written_ptr_q) == PtrWidth'(write_q));

  ReadEnableCurrent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_enable_q == ((wr_ptr_q != rd_ptr_q) && !read_q));

  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
