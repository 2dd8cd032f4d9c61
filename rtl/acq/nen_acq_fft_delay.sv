// Feedback delay line of one acquisition FFT stage, in flops or in a RAM of four points a word.
module nen_acq_fft_delay #(
    parameter int unsigned DepthLog2 = 4,
    parameter int unsigned Width = 48,
    localparam int unsigned Depth = 2 ** DepthLog2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             shift_i,  // take data_i; data_o moves to the next word
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o    // the word taken Depth shifts before the next one
);

  localparam int unsigned MaxFlopDepthLog2 = 5;  // a few dozen words stay in flops
  localparam int unsigned MinPortDepthLog2 = 10;  // single port from here on
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneWidth = 2;

  if (DepthLog2 <= MaxFlopDepthLog2) begin : g_flops

    // SHIFT REGISTER
    logic [Width-1:0] line_q[Depth];

    always_ff @(posedge clk_i) begin
      if (shift_i) begin
        line_q[0] <= data_i;
        for (int unsigned i = 1; i < Depth; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end

    assign data_o = line_q[Depth-1];

  end else begin : g_ram

    // A word holds four consecutive points. It is written in the cycle after the shift that
    // completes it and read in the cycle after the first shift of the group before its turn, so
    // the write and the read never fall in one cycle and a single-port RAM serves both.
    localparam int unsigned Words = Depth / Lanes;
    localparam int unsigned AddrWidth = DepthLog2 - LaneWidth;
    localparam int unsigned WordWidth = Lanes * Width;

    logic [DepthLog2-1:0] count_q;
    logic [LaneWidth-1:0] lane;
    logic [AddrWidth-1:0] group;
    logic write_q;
    logic read_q;
    logic fetched_q;
    logic [AddrWidth-1:0] write_addr_q;
    logic [AddrWidth-1:0] read_addr_q;
    logic [Width-1:0] gather_q[Lanes];
    logic [Width-1:0] next_q[Lanes];
    logic [Width-1:0] scatter_q[Lanes];
    logic [WordWidth-1:0] write_word;
    logic [WordWidth-1:0] read_word;

    assign lane  = count_q[LaneWidth-1:0];
    assign group = count_q[DepthLog2-1:LaneWidth];

    // SCHEDULE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q      <= '0;
        write_q      <= 1'b0;
        read_q       <= 1'b0;
        fetched_q    <= 1'b0;
        write_addr_q <= '0;
        read_addr_q  <= '0;
      end else begin
        write_q   <= shift_i && (lane == LaneWidth'(Lanes - 1));
        read_q    <= shift_i && (lane == '0);
        fetched_q <= read_q;
        if (shift_i) begin
          count_q <= count_q + 1'b1;
        end
        if (shift_i && lane == LaneWidth'(Lanes - 1)) begin
          write_addr_q <= group;
        end
        if (shift_i && lane == '0) begin
          read_addr_q <= group + 1'b1;
        end
      end
    end

    // GATHER
    always_ff @(posedge clk_i) begin
      if (shift_i) begin
        gather_q[lane] <= data_i;
      end
    end

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign write_word[l*Width+:Width] = gather_q[l];
    end

    // STORAGE
    if (DepthLog2 >= MinPortDepthLog2) begin : g_single_port
      nen_ram_sp #(
          .WORDS(Words),
          .WIDTH(WordWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (write_q || read_q),
          .we_i   (write_q),
          .addr_i (write_q ? write_addr_q : read_addr_q),
          .wdata_i(write_word),
          .rdata_o(read_word)
      );
    end else begin : g_two_port
      nen_ram_1r1w #(
          .WORDS(Words),
          .WIDTH(WordWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (write_q),
          .waddr_i(write_addr_q),
          .wdata_i(write_word),
          .re_i   (read_q),
          .raddr_i(read_addr_q),
          .rdata_o(read_word)
      );
    end

    // SCATTER
    always_ff @(posedge clk_i) begin
      if (fetched_q) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          next_q[l] <= read_word[l*Width+:Width];
        end
      end
      if (shift_i && lane == LaneWidth'(Lanes - 1)) begin
        scatter_q <= next_q;
      end
    end

    assign data_o = scatter_q[lane];

    // ASSERTIONS
`ifndef SYNTHESIS
    WriteReadApart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_q && read_q));

    // The next word must be in place before the last lane of the current one is taken.
    FetchBeforeUse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shift_i && lane == LaneWidth'(Lanes - 1) |-> !read_q && !fetched_q);
`endif

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ShiftKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(shift_i));
`endif

endmodule
