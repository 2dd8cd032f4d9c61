// Shared memory-code RAM, arbitrated round-robin among the lanes, acquisition and the host.
module nen_code_ram
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type req_t = code_ram_req_t,
    parameter type rsp_t = code_ram_rsp_t,
    localparam int unsigned Lanes = CFG.bands * CFG.lanes_per_band,
    localparam int unsigned Ports = Lanes + 2,  // lanes, then acquisition, then host
    localparam int unsigned PortHost = Lanes + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Ports-1:0] req_valid_i,
    output logic [Ports-1:0] req_ready_o,
    input  req_t [Ports-1:0] req_i,
    output rsp_t [Ports-1:0] rsp_o
);

  localparam int unsigned WordWidth = 64;
  localparam int unsigned PortWidth = $clog2(Ports);

  if (CFG.code_ram_words != 2 ** CodeRamAddrWidth) begin : g_size_check
    $error("code RAM words must match CodeRamAddrWidth");
  end

  logic                        running_q;
  logic [           Ports-1:0] requests;
  logic [           Ports-1:0] grant;
  logic [       PortWidth-1:0] grant_index;
  logic [CodeRamAddrWidth-1:0] grant_addr;
  logic                        grant_write;

  logic                        access_q;
  logic                        access_write_q;
  logic [CodeRamAddrWidth-1:0] access_addr_q;
  logic [       WordWidth-1:0] access_wdata_q;
  logic [       PortWidth-1:0] access_port_q;

  logic [       WordWidth-1:0] ram_rdata;
  logic                        read_q;
  logic [       PortWidth-1:0] read_port_q;
  logic [           Ports-1:0] rsp_valid_q;
  logic [       WordWidth-1:0] rdata_q;

  // ARBITRATION
  // Grants wait for the first cycle after reset, so no port is accepted while the RAM is in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign requests = req_valid_i & {Ports{running_q}};

  nen_arb_rr #(
      .N(Ports)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (requests),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign req_ready_o = grant;
  assign grant_addr  = req_i[grant_index].addr;
  assign grant_write = grant[PortHost] && req_i[PortHost].write;

  // ACCESS
  // Write flag and data are taken from the host port alone, the only writer. This keeps the
  // other ports' write data out of the registers, which saves a 64-bit multiplexer and the hold
  // buffers a unit layout puts on every input that runs straight into a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_port_q <= '0;
    end else begin
      access_q <= grant != '0;
      access_write_q <= grant_write;
      if (grant != '0) begin
        access_addr_q <= grant_addr;
        access_port_q <= grant_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant[PortHost]) begin
      access_wdata_q <= req_i[PortHost].wdata;
    end
  end

  nen_ram_sp #(
      .WORDS(CFG.code_ram_words),
      .WIDTH(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (access_q),
      .we_i   (access_write_q),
      .addr_i (access_addr_q),
      .wdata_i(access_wdata_q),
      .rdata_o(ram_rdata)
  );

  // READ DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_port_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      read_q <= access_q && !access_write_q;
      read_port_q <= access_port_q;
      for (int i = 0; i < Ports; i++) begin
        rsp_valid_q[i] <= read_q && (read_port_q == PortWidth'(i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= ram_rdata;
    end
  end

  always_comb begin
    for (int i = 0; i < Ports; i++) begin
      rsp_o[i] = '0;
      rsp_o[i].valid = rsp_valid_q[i];
      rsp_o[i].rdata = rdata_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  GrantEveryCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (requests != '0) |-> $onehot(grant));

  ReadLatency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant != '0) && !grant_write |-> ##CodeRamReadLatency rsp_valid_q != '0);

  OneResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_valid_q));

  for (genvar i = 0; i < Ports; i++) begin : g_port
    int unsigned waited_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= 0;
      end else if (req_valid_i[i] && !req_ready_o[i] && running_q) begin
        waited_q <= waited_q + 1;
      end else begin
        waited_q <= 0;
      end
    end

    // Every port is served within one turn of each other port.
    NotStarved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < Ports);

    RequestHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[i] && !req_ready_o[i] |=> req_valid_i[i] && $stable(
        req_i[i]
    ));

    if (i != PortHost) begin : g_reader
      ReadOnly :
      assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[i] |-> !req_i[i].write);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
