// One-read one-write RAM on one clock with read data one cycle after the read.
module nen_ram_1r1w
  import nen_ram_pkg::*;
#(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    parameter type data_t = logic [WIDTH-1:0],
    localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  we_i,
    input  logic  [AddrWidth-1:0] waddr_i,
    input  data_t                 wdata_i,
    input  logic                  re_i,
    input  logic  [AddrWidth-1:0] raddr_i,
    output data_t                 rdata_o   // valid in the cycle after a read only
);

  localparam int unsigned Bits = $bits(data_t);

  localparam bit UseMacros = use_macros(WORDS, Bits);

  if (!UseMacros) begin : g_array

    // BEHAVIORAL ARRAY
    // A read of the word being written in the same cycle returns the old word.
    data_t memory_q[WORDS];
    data_t rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // MACRO TILING
    localparam int unsigned Kind = pick_macro(RamOneReadOneWrite, WORDS, Bits);
    localparam int unsigned TileWords = macro_words(RamOneReadOneWrite, Kind);
    localparam int unsigned TileBits = macro_bits(RamOneReadOneWrite, Kind);
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Rows = (WORDS + TileWords - 1) / TileWords;
    localparam int unsigned Columns = (Bits + TileBits - 1) / TileBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = TileAddrWidth + RowWidth;

    logic                         clk_fall;
    logic                         ram_write_q;
    logic                         ram_read_q;
    logic  [       AddrWidth-1:0] ram_waddr_q;
    logic  [       AddrWidth-1:0] ram_raddr_q;
    data_t                        ram_wdata_q;

    logic  [   WideAddrWidth-1:0] wide_waddr;
    logic  [   WideAddrWidth-1:0] wide_raddr;
    logic  [        RowWidth-1:0] write_row;
    logic  [        RowWidth-1:0] read_row;
    logic  [        RowWidth-1:0] read_row_q;
    logic  [        RowWidth-1:0] input_read_row;
    logic  [Columns*TileBits-1:0] wdata_padded;
    logic  [Columns*TileBits-1:0] rdata_rows     [Rows];

    // INPUT STAGE
    // The inputs are copied to the macros on the falling edge, because the macros' own clock tree
    // arrives later than the registers' and their pins need 50 ps of hold at both corners. The
    // macro pins then have half a period of hold margin, and the macros still take the access on
    // the next rising edge. The enables are reset, so they run on the inverted clock.
    // A reset that ends between a falling and a rising edge keeps them clear through that rising
    // edge, so an access presented then is lost. The reset synchronizer releases after a rising edge.
    nen_clk_inv u_clk_fall (
        .clk_i (clk_i),
        .clk_no(clk_fall)
    );

    always_ff @(posedge clk_fall or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_write_q <= 1'b0;
        ram_read_q  <= 1'b0;
      end else begin
        ram_write_q <= we_i;
        ram_read_q  <= re_i;
      end
    end

    always_ff @(negedge clk_i) begin
      ram_waddr_q <= waddr_i;
      ram_raddr_q <= raddr_i;
      ram_wdata_q <= wdata_i;
    end

    assign wide_waddr = WideAddrWidth'(ram_waddr_q);
    assign wide_raddr = WideAddrWidth'(ram_raddr_q);
    assign write_row = wide_waddr[WideAddrWidth-1-:RowWidth];
    assign read_row = wide_raddr[WideAddrWidth-1-:RowWidth];
    assign wdata_padded = (Columns * TileBits)'(ram_wdata_q);

    // READ ROW
    // Taken from the inputs on the rising edge the macros take the access, which the stage holds
    // by then, so this path keeps a full period.
    assign input_read_row = RowWidth'(WideAddrWidth'(raddr_i) >> TileAddrWidth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= input_read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = ram_write_q && (write_row == RowWidth'(r));
      assign read_enable  = ram_read_q && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileBits-1:0] tile_rdata;
        assign rdata_rows[r][c*TileBits+:TileBits] = tile_rdata;

        case (Kind)
          0: begin : g_kind
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (wide_waddr[TileAddrWidth-1:0]),
                .wdata_in (wdata_padded[c*TileBits+:TileBits]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (wide_raddr[TileAddrWidth-1:0]),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_kind
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (wide_waddr[TileAddrWidth-1:0]),
                .wdata_in (wdata_padded[c*TileBits+:TileBits]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (wide_raddr[TileAddrWidth-1:0]),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_kind
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (wide_waddr[TileAddrWidth-1:0]),
                .wdata_in (wdata_padded[c*TileBits+:TileBits]),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (wide_raddr[TileAddrWidth-1:0]),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    assign rdata_o = data_t'(rdata_rows[read_row_q][Bits-1:0]);

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  WriteAddressInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < WORDS);

  ReadAddressInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < WORDS);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));

  // The input stage adds no cycle, so at each rising edge the macros see the wrapper's inputs.
  // Inputs that change after the falling edge would be missed.
  if (UseMacros) begin : g_stage_check
    StageFollowsEnables :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_macro.ram_write_q == we_i && g_macro.ram_read_q == re_i);

    StageFollowsWrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        we_i |-> g_macro.ram_waddr_q == waddr_i && g_macro.ram_wdata_q == wdata_i);

    StageFollowsRead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> g_macro.ram_raddr_q == raddr_i);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
