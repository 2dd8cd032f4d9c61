// Random valid and ready traffic through one single-clock FIFO or register slice, with a scoreboard.
module nen_stream_checker #(
    parameter type data_t = logic [31:0],
    parameter bit SLICE = 1'b0,  // nen_slice, else nen_fifo_sync of DEPTH entries
    parameter int unsigned DEPTH = 4
) (
    input logic        clk,
    input logic        rst_n,
    input int unsigned in_percent,
    input int unsigned out_percent,
    input logic        checking
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Bits = $bits(data_t);
  localparam int unsigned Capacity = SLICE ? 2 : DEPTH;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic in_valid = 1'b0;
  logic in_ready;
  data_t in_data = '0;
  logic out_valid;
  logic out_ready_q = 1'b0;
  logic flip = 1'b0;
  logic out_ready;
  data_t out_data;
  logic [CountWidth-1:0] count;

  assign out_ready = out_ready_q ^ flip;

  if (SLICE) begin : g_slice
    nen_slice #(
        .data_t(data_t)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );

    assign count = '0;

    // The input ready must not follow the output ready within a cycle.
    always @(negedge clk) begin
      logic ready_before;
      if (checking && rst_n) begin
        ready_before = in_ready;
        flip = 1'b1;
        #10;
        if (in_ready != ready_before) $fatal(1, "input ready follows output ready");
        flip = 1'b0;
      end
    end
  end else begin : g_fifo
    nen_fifo_sync #(
        .data_t(data_t),
        .DEPTH (DEPTH)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // SCOREBOARD
  data_t expected[$];
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_cycles = 0;
  int unsigned both_cycles = 0;
  int unsigned withdrawn = 0;
  int unsigned resets = 0;
  int unsigned first_accesses = 0;
  logic after_reset = 1'b0;

  function automatic data_t random_item();
    logic [Bits-1:0] bits;
    for (int i = 0; i < Bits; i += 32) begin
      bits = (bits << 32) | Bits'($urandom());
    end
    return data_t'(bits);
  endfunction

  always @(negedge rst_n) begin
    expected.delete();
    resets++;
    after_reset = 1'b1;
  end

  always @(posedge clk) begin
    if (checking && rst_n) begin
      if (!SLICE && count != CountWidth'(expected.size())) begin
        $fatal(1, "count %0d, expected %0d", count, expected.size());
      end
      if (in_ready != (expected.size() < Capacity))
        $fatal(1, "in_ready %b with %0d items held", in_ready, expected.size());
      if (out_valid != (expected.size() > 0))
        $fatal(1, "out_valid %b with %0d items held", out_valid, expected.size());

      if (after_reset) begin
        if (!(in_valid && in_ready)) $fatal(1, "no transfer in the first cycle after reset");
        first_accesses++;
        after_reset = 1'b0;
      end

      // Pop before push, so a full unit can take an item while it is read.
      if (out_valid && out_ready) begin
        if (out_data !== expected[0]) $fatal(1, "read %h, expected %h", out_data, expected[0]);
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
      if (in_valid && !in_ready) full_cycles++;
      if (in_valid && in_ready && out_valid && out_ready) both_cycles++;
    end

    // An offer that was not taken may be withdrawn or changed, which the slice must tolerate.
    if (SLICE && in_valid && !in_ready && $urandom_range(99) < 20) withdrawn++;
    in_valid <= after_reset || ($urandom_range(99) < in_percent);
    in_data <= random_item();
    out_ready_q <= $urandom_range(99) < out_percent;
  end

endmodule
