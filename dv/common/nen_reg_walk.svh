// Host accesses and register walk against a DPI register table, included in a testbench module.
// The module holds an nen_axil_host u_host and names its table after the include, for example
// NEN_REG_TABLE(acq_reg) for acq_reg_count, acq_reg_name and so on. Where registers refuse some
// values it first defines NEN_REG_WALK_LEGAL(name, value), which makes the random value legal.

  // REGISTER TABLE
`ifndef NEN_REG_TABLE
`define NEN_REG_TABLE(prefix) \
  import "DPI-C" prefix``_count = function int reg_count(); \
  import "DPI-C" prefix``_name = function string reg_name(int i); \
  import "DPI-C" prefix``_offset = function int unsigned reg_offset(int i); \
  import "DPI-C" prefix``_access = function int unsigned reg_access(int i); \
  import "DPI-C" prefix``_reset = function int unsigned reg_reset(int i); \
  import "DPI-C" prefix``_mask = function int unsigned reg_mask(int i);
`endif

  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessRo = 1;
  localparam int unsigned AccessRov = 2;  // read-only, changed by the hardware
  localparam int unsigned AccessW1c = 3;
  localparam int unsigned AccessWo = 4;

  longint unsigned checks = 0;
  logic [31:0] reg_base = '0;  // added to every address of the accesses below

  // WALK OPTIONS
  // A bench sets them before its walk. By default a read-write register takes all ones and any
  // random value, a volatile one is compared with its reset value and takes 5a5a5a5a, and a
  // write-one-to-clear one takes its mask.
  bit walk_in_mask = 1'b0;  // its mask and a random value inside it instead
  bit walk_volatile_inverted = 1'b0;  // the inverted reset value instead of 5a5a5a5a
  bit walk_volatile_live = 1'b0;  // volatile registers follow live inputs and are not compared
  bit walk_w1c_ones = 1'b0;  // all ones instead of the mask

  // HOST ACCESSES
  task automatic wr(int unsigned addr, logic [31:0] data,
                    nen_pkg::axi_resp_e resp = nen_pkg::RespOkay, logic [3:0] strobe = '1);
    u_host.write(reg_base + addr, data, resp, strobe);
    checks++;
  endtask

  task automatic rd_check(int unsigned addr, logic [31:0] data, logic [31:0] mask = '1);
    u_host.read_check(reg_base + addr, data, mask);
    checks++;
  endtask

  task automatic rd(int unsigned addr, output logic [31:0] data,
                    input nen_pkg::axi_resp_e resp = nen_pkg::RespOkay);
    u_host.read(reg_base + addr, data, resp);
    checks++;
  endtask

  function automatic int find(int unsigned offset);
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_offset(i) == offset) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned reg_at(string name);
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_name(i) == name) return reg_offset(i);
    end
    $fatal(1, "no register %s in the header", name);
    return 0;
  endfunction

  // WALK
  // A read-write register reads its reset value, keeps exactly the writable bits of the fill and of
  // a random value, and is put back.
  task automatic reg_walk_rw(int i, logic [31:0] fill);
    int unsigned offset = reg_offset(i);
    logic [31:0] mask = reg_mask(i);
    logic [31:0] pattern;
    rd_check(offset, reg_reset(i));
    wr(offset, fill);
    rd_check(offset, fill & mask);
    pattern = walk_in_mask ? $urandom & mask : $urandom;
`ifdef NEN_REG_WALK_LEGAL
    pattern = `NEN_REG_WALK_LEGAL(reg_name(i), pattern);
`endif
    wr(offset, pattern);
    rd_check(offset, pattern & mask);
    wr(offset, reg_reset(i));
    rd_check(offset, reg_reset(i));
  endtask

  // a read-only register refuses a write and keeps its value
  task automatic reg_walk_ro(int i, logic [31:0] value);
    int unsigned offset = reg_offset(i);
    rd_check(offset, reg_reset(i));
    wr(offset, value, nen_pkg::RespSlverr);
    rd_check(offset, reg_reset(i));
  endtask

  task automatic reg_walk(int i);
    int unsigned offset = reg_offset(i);
    logic [31:0] data;
    case (reg_access(i))
      AccessRw: reg_walk_rw(i, walk_in_mask ? reg_mask(i) : 32'hffff_ffff);
      AccessRo: reg_walk_ro(i, ~reg_reset(i));
      AccessRov: begin
        if (walk_volatile_live) begin
          rd(offset, data);
          wr(offset, 32'h5a5a_5a5a, nen_pkg::RespSlverr);
        end else begin
          reg_walk_ro(i, walk_volatile_inverted ? ~reg_reset(i) : 32'h5a5a_5a5a);
        end
      end
      AccessW1c: begin
        rd_check(offset, reg_reset(i));
        wr(offset, walk_w1c_ones ? 32'hffff_ffff : reg_mask(i));
        rd_check(offset, reg_reset(i));
      end
      AccessWo: begin
        rd(offset, data, nen_pkg::RespSlverr);
        checks++;
        if (data != 0) $fatal(1, "%s: SLVERR read returned data", reg_name(i));
      end
      default: $fatal(1, "%s: unknown access type %0d", reg_name(i), reg_access(i));
    endcase
  endtask

  task automatic reg_walk_all();
    for (int i = 0; i < reg_count(); i++) reg_walk(i);
  endtask

  // reset values alone, with no write
  task automatic reg_reset_values();
    logic [31:0] data;
    for (int i = 0; i < reg_count(); i++) begin
      if (reg_access(i) == AccessWo) rd(reg_offset(i), data, nen_pkg::RespSlverr);
      else if (reg_access(i) == AccessRov && walk_volatile_live) rd(reg_offset(i), data);
      else rd_check(reg_offset(i), reg_reset(i));
    end
  endtask

  // ADDRESS SCAN
  // Every word below dense_end and one every step above, up to scan_end, answers OKAY exactly
  // when the table lists a readable register there. Elsewhere a read returns zero and a write is
  // refused.
  task automatic reg_scan(int unsigned dense_end, int unsigned step, int unsigned scan_end);
    for (int unsigned a = 0; a < scan_end; a += (a < dense_end) ? 4 : step) begin
      int i = find(a);
      bit readable = (i >= 0) && reg_access(i) != AccessWo;
      logic [31:0] data;
      rd(a, data, readable ? nen_pkg::RespOkay : nen_pkg::RespSlverr);
      if (i < 0) begin
        checks++;
        if (data != 0) $fatal(1, "SLVERR read at %h returned data", a);
        wr(a, 32'hffff_ffff, nen_pkg::RespSlverr);
      end
    end
  endtask

`ifdef NEN_REG_WALK_LEGAL
`undef NEN_REG_WALK_LEGAL
`endif
