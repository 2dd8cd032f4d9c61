// Single-port RAM with one access per cycle and read data one cycle after the read.
module nen_ram_sp
  import nen_ram_pkg::*;
#(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    parameter type data_t = logic [WIDTH-1:0],
    localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  req_i,    // read or write this cycle
    input  logic                  we_i,     // write when req_i is set
    input  logic  [AddrWidth-1:0] addr_i,
    input  data_t                 wdata_i,
    output data_t                 rdata_o   // valid in the cycle after a read only
);

  localparam int unsigned Bits = $bits(data_t);

  localparam bit UseMacros = use_macros(WORDS, Bits);

  if (!UseMacros) begin : g_array

    // BEHAVIORAL ARRAY
    data_t memory_q[WORDS];
    data_t rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // MACRO TILING
    localparam int unsigned Kind = pick_macro(RamSinglePort, WORDS, Bits);
    localparam int unsigned TileWords = macro_words(RamSinglePort, Kind);
    localparam int unsigned TileBits = macro_bits(RamSinglePort, Kind);
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Rows = (WORDS + TileWords - 1) / TileWords;
    localparam int unsigned Columns = (Bits + TileBits - 1) / TileBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = TileAddrWidth + RowWidth;

    logic                         clk_fall;
    logic                         ram_req_q;
    logic                         ram_write_q;
    logic  [       AddrWidth-1:0] ram_addr_q;
    data_t                        ram_wdata_q;

    logic  [   WideAddrWidth-1:0] wide_addr;
    logic  [   TileAddrWidth-1:0] tile_addr;
    logic  [        RowWidth-1:0] row;
    logic  [        RowWidth-1:0] read_row_q;
    logic  [        RowWidth-1:0] input_row;
    logic  [Columns*TileBits-1:0] wdata_padded;
    logic  [Columns*TileBits-1:0] rdata_rows   [Rows];

    // INPUT STAGE
    // The inputs are copied to the macros on the falling edge, because the macros' own clock tree
    // arrives later than the registers' and their pins need 50 ps of hold at both corners. The
    // macro pins then have half a period of hold margin, and the macros still take the access on
    // the next rising edge. The request and write flags are reset, so they run on the inverted
    // clock.
    // A reset that ends between a falling and a rising edge keeps them clear through that rising
    // edge, so an access presented then is lost. The reset synchronizer releases after a rising edge.
    nen_clk_inv u_clk_fall (
        .clk_i (clk_i),
        .clk_no(clk_fall)
    );

    always_ff @(posedge clk_fall or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_req_q   <= 1'b0;
        ram_write_q <= 1'b0;
      end else begin
        ram_req_q   <= req_i;
        ram_write_q <= we_i;
      end
    end

    always_ff @(negedge clk_i) begin
      ram_addr_q  <= addr_i;
      ram_wdata_q <= wdata_i;
    end

    assign wide_addr = WideAddrWidth'(ram_addr_q);
    assign tile_addr = wide_addr[TileAddrWidth-1:0];
    assign row = wide_addr[WideAddrWidth-1-:RowWidth];
    assign wdata_padded = (Columns * TileBits)'(ram_wdata_q);

    // READ ROW
    // Taken from the inputs on the rising edge the macros take the access, which the stage holds
    // by then, so this path keeps a full period.
    assign input_row = RowWidth'(WideAddrWidth'(addr_i) >> TileAddrWidth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= input_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;
      assign enable = ram_req_q && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileBits-1:0] tile_rdata;
        assign rdata_rows[r][c*TileBits+:TileBits] = tile_rdata;

        case (Kind)
          0: begin : g_kind
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_kind
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_kind
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_kind
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_kind
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_kind
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (ram_write_q),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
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
  AddressInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < WORDS);

  RequestKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));

  WriteEnableKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(we_i));

  // The input stage adds no cycle, so at each rising edge the macros see the wrapper's inputs.
  // Inputs that change after the falling edge would be missed.
  if (UseMacros) begin : g_stage_check
    StageFollowsRequest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_macro.ram_req_q == req_i && (!req_i || g_macro.ram_write_q == we_i));

    StageFollowsAddress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> g_macro.ram_addr_q == addr_i);

    StageFollowsData :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i && we_i |-> g_macro.ram_wdata_q == wdata_i);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
