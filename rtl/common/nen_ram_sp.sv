// Single-port RAM with one access per cycle and read data one cycle after the read.
module nen_ram_sp #(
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

  // MACRO TABLE
  // Footprints include the placement halo, in square micrometres.
  localparam int unsigned MacroKinds = 6;

  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 256;  // fakeram7_256x256
      1: return 64;  // fakeram7_64x256
      2: return 2048;  // fakeram7_2048x39
      3: return 256;  // fakeram_256x128
      4: return 256;  // fakeram_256x64
      default: return 512;  // fakeram_512x8
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 128;
      4: return 64;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 3278;
      1: return 1892;
      2: return 4151;
      3: return 1823;
      4: return 953;
      default: return 376;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    return ((WORDS + macro_words(kind) - 1) / macro_words(kind)) *
        ((Bits + macro_bits(kind) - 1) / macro_bits(kind));
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MacroKinds; kind++) begin
      if (tiles(kind) * macro_footprint(kind) < tiles(best) * macro_footprint(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef NEN_ASAP7_MACROS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (WORDS * Bits > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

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
    localparam int unsigned Kind = pick_macro();
    localparam int unsigned TileWords = macro_words(Kind);
    localparam int unsigned TileBits = macro_bits(Kind);
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Rows = (WORDS + TileWords - 1) / TileWords;
    localparam int unsigned Columns = (Bits + TileBits - 1) / TileBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = TileAddrWidth + RowWidth;

    logic [WideAddrWidth-1:0] wide_addr;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [Columns*TileBits-1:0] wdata_padded;
    logic [Columns*TileBits-1:0] rdata_rows[Rows];

    assign wide_addr = WideAddrWidth'(addr_i);
    assign tile_addr = wide_addr[TileAddrWidth-1:0];
    assign row = wide_addr[WideAddrWidth-1-:RowWidth];
    assign wdata_padded = (Columns * TileBits)'(wdata_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;
      assign enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileBits-1:0] tile_rdata;
        assign rdata_rows[r][c*TileBits+:TileBits] = tile_rdata;

        case (Kind)
          0: begin : g_kind
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_kind
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_kind
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_kind
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[c*TileBits+:TileBits]),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_kind
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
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
                .we_in  (we_i),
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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
