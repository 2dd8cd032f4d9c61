// AXI4-Lite address decoder that passes one transaction at a time to one of several register blocks.
module nen_axil_demux
  import nen_pkg::*;
#(
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    parameter int unsigned SLAVES = 2,
    parameter logic [SLAVES-1:0][AxilAddrWidth-1:0] BASE = '0,  // aligned to its size
    parameter logic [SLAVES-1:0][AxilAddrWidth-1:0] SIZE = '0  // bytes, a power of two
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axil_req_t host_req_i,
    output axil_rsp_t host_rsp_o,
    output axil_req_t slave_req_o[SLAVES],
    input  axil_rsp_t slave_rsp_i[SLAVES]
);

  localparam int unsigned SlaveWidth = (SLAVES > 1) ? $clog2(SLAVES) : 1;

  typedef logic [AxilAddrWidth-1:0] addr_t;
  typedef logic [SlaveWidth-1:0] slave_t;

  typedef enum logic [2:0] {
    DemuxIdle,
    DemuxWriteAccept,
    DemuxReadAccept,
    DemuxWrite,
    DemuxRead,
    DemuxWriteResp,
    DemuxReadResp
  } demux_state_e;

  demux_state_e state_q;
  logic prefer_read_q;
  logic aw_sent_q;
  logic w_sent_q;
  addr_t addr_q;
  logic [AxilDataWidth-1:0] wdata_q;
  logic [AxilDataWidth/8-1:0] wstrb_q;
  logic [2:0] prot_q;
  logic mapped_q;
  slave_t slave_q;
  axi_resp_e resp_q;
  logic [AxilDataWidth-1:0] rdata_q;

  logic write_pending;
  logic read_pending;
  addr_t decode_addr;
  logic mapped;
  slave_t slave;
  axil_rsp_t target;

  assign write_pending = host_req_i.aw_valid && host_req_i.w_valid;
  assign read_pending  = host_req_i.ar_valid;

  // DECODE
  function automatic logic hit(addr_t addr, int unsigned s);
    return (addr & ~(SIZE[s] - 1'b1)) == BASE[s];
  endfunction

  assign decode_addr = (state_q == DemuxWriteAccept) ? host_req_i.aw_addr : host_req_i.ar_addr;

  always_comb begin
    mapped = 1'b0;
    slave  = '0;
    for (int unsigned s = 0; s < SLAVES; s++) begin
      if (hit(decode_addr, s)) begin
        mapped = 1'b1;
        slave  = slave_t'(s);
      end
    end
  end

  // HOST SIDE
  // Every ready and valid is a decode of the state register, so all are low in reset.
  always_comb begin
    host_rsp_o = '0;
    host_rsp_o.aw_ready = (state_q == DemuxWriteAccept);
    host_rsp_o.w_ready = (state_q == DemuxWriteAccept);
    host_rsp_o.ar_ready = (state_q == DemuxReadAccept);
    host_rsp_o.b_valid = (state_q == DemuxWriteResp);
    host_rsp_o.b_resp = resp_q;
    host_rsp_o.r_valid = (state_q == DemuxReadResp);
    host_rsp_o.r_resp = resp_q;
    host_rsp_o.r_data = rdata_q;
  end

  // SLAVE SIDE
  // Each block sees the offset within its own window.
  for (genvar s = 0; s < SLAVES; s++) begin : g_slave
    logic selected;
    assign selected = mapped_q && (slave_q == slave_t'(s));

    always_comb begin
      slave_req_o[s] = '0;
      slave_req_o[s].aw_addr = addr_q & (SIZE[s] - 1'b1);
      slave_req_o[s].aw_prot = prot_q;
      slave_req_o[s].w_data = wdata_q;
      slave_req_o[s].w_strb = wstrb_q;
      slave_req_o[s].ar_addr = addr_q & (SIZE[s] - 1'b1);
      slave_req_o[s].ar_prot = prot_q;
      slave_req_o[s].aw_valid = selected && (state_q == DemuxWrite) && !aw_sent_q;
      slave_req_o[s].w_valid = selected && (state_q == DemuxWrite) && !w_sent_q;
      slave_req_o[s].b_ready = selected && (state_q == DemuxWrite);
      slave_req_o[s].ar_valid = selected && (state_q == DemuxRead) && !aw_sent_q;
      slave_req_o[s].r_ready = selected && (state_q == DemuxRead);
    end
  end

  assign target = slave_rsp_i[slave_q];

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DemuxIdle;
      prefer_read_q <= 1'b0;
      aw_sent_q     <= 1'b0;
      w_sent_q      <= 1'b0;
      addr_q        <= '0;
      wdata_q       <= '0;
      wstrb_q       <= '0;
      prot_q        <= '0;
      mapped_q      <= 1'b0;
      slave_q       <= '0;
      resp_q        <= RespOkay;
      rdata_q       <= '0;
    end else begin
      unique case (state_q)
        // reads and writes alternate when both wait
        DemuxIdle: begin
          if (write_pending && (!read_pending || !prefer_read_q)) begin
            state_q <= DemuxWriteAccept;
          end else if (read_pending) begin
            state_q <= DemuxReadAccept;
          end
        end
        DemuxWriteAccept: begin
          prefer_read_q <= 1'b1;
          addr_q        <= host_req_i.aw_addr;
          prot_q        <= host_req_i.aw_prot;
          wdata_q       <= host_req_i.w_data;
          wstrb_q       <= host_req_i.w_strb;
          mapped_q      <= mapped;
          slave_q       <= slave;
          aw_sent_q     <= 1'b0;
          w_sent_q      <= 1'b0;
          state_q       <= DemuxWrite;
        end
        DemuxReadAccept: begin
          prefer_read_q <= 1'b0;
          addr_q        <= host_req_i.ar_addr;
          prot_q        <= host_req_i.ar_prot;
          mapped_q      <= mapped;
          slave_q       <= slave;
          aw_sent_q     <= 1'b0;
          state_q       <= DemuxRead;
        end
        DemuxWrite: begin
          if (!mapped_q) begin
            resp_q  <= RespSlverr;
            state_q <= DemuxWriteResp;
          end else begin
            if (target.aw_ready) aw_sent_q <= 1'b1;
            if (target.w_ready) w_sent_q <= 1'b1;
            if (target.b_valid) begin
              resp_q  <= target.b_resp;
              state_q <= DemuxWriteResp;
            end
          end
        end
        DemuxRead: begin
          if (!mapped_q) begin
            resp_q  <= RespSlverr;
            rdata_q <= '0;
            state_q <= DemuxReadResp;
          end else begin
            if (target.ar_ready) aw_sent_q <= 1'b1;
            if (target.r_valid) begin
              resp_q  <= target.r_resp;
              rdata_q <= target.r_data;
              state_q <= DemuxReadResp;
            end
          end
        end
        DemuxWriteResp: begin
          if (host_req_i.b_ready) state_q <= DemuxIdle;
        end
        default: begin
          if (host_req_i.r_ready) state_q <= DemuxIdle;
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  WriteAcceptValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == DemuxWriteAccept) |-> write_pending);

  ReadAcceptValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == DemuxReadAccept) |-> read_pending);

  HostWriteHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_o.b_valid && !host_req_i.b_ready |=> host_rsp_o.b_valid && $stable(
      host_rsp_o.b_resp
  ));

  HostReadHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_o.r_valid && !host_req_i.r_ready |=> host_rsp_o.r_valid && $stable(
      host_rsp_o.r_data
  ) && $stable(
      host_rsp_o.r_resp
  ));

  // A block must not answer a write before it took both its address and its data.
  for (genvar s = 0; s < SLAVES; s++) begin : g_sva
    ResponseAfterRequest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slave_req_o[s].b_ready && slave_rsp_i[s].b_valid |->
        (aw_sent_q || slave_rsp_i[s].aw_ready) && (w_sent_q || slave_rsp_i[s].w_ready));
  end
`endif

endmodule
