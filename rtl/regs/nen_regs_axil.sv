// AXI4-Lite slave that serves one transaction at a time through a register request port.
module nen_regs_axil #(
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    parameter int unsigned ADDR_WIDTH = 16  // decoded address bits
) (
    input logic clk_i,
    input logic rst_ni,

    // Protection attributes are accepted and not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t axil_rsp_o,

    // Register port, one request until done
    output logic                  reg_valid_o,
    output logic                  reg_write_o,
    output logic [ADDR_WIDTH-1:0] reg_addr_o,
    output logic [          31:0] reg_wdata_o,
    output logic                  reg_illegal_o,  // misaligned, out of range or partial strobe
    input  logic                  reg_done_i,
    input  logic                  reg_error_i,
    input  logic [          31:0] reg_rdata_i
);

  import nen_pkg::*;

  typedef enum logic [2:0] {
    SlaveIdle,
    SlaveWriteAccept,
    SlaveReadAccept,
    SlaveExecute,
    SlaveWriteResponse,
    SlaveReadResponse
  } slave_state_e;

  slave_state_e state_q;
  logic write_q;
  logic prefer_read_q;
  logic [ADDR_WIDTH-1:0] addr_q;
  logic [31:0] wdata_q;
  logic illegal_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic write_pending;
  logic read_pending;

  assign write_pending = axil_req_i.aw_valid && axil_req_i.w_valid;
  assign read_pending  = axil_req_i.ar_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SlaveIdle;
      write_q       <= 1'b0;
      prefer_read_q <= 1'b0;
      addr_q        <= '0;
      wdata_q       <= '0;
      illegal_q     <= 1'b0;
      error_q       <= 1'b0;
      rdata_q       <= '0;
    end else begin
      case (state_q)
        // reads and writes alternate when both wait
        SlaveIdle: begin
          if (write_pending && (!read_pending || !prefer_read_q)) begin
            state_q <= SlaveWriteAccept;
          end else if (read_pending) begin
            state_q <= SlaveReadAccept;
          end
        end

        SlaveWriteAccept: begin
          write_q <= 1'b1;
          prefer_read_q <= 1'b1;
          addr_q <= axil_req_i.aw_addr[ADDR_WIDTH-1:0];
          wdata_q <= axil_req_i.w_data;
          illegal_q     <= (axil_req_i.aw_addr[1:0] != 2'b00) ||
              (axil_req_i.aw_addr[AxilAddrWidth-1:ADDR_WIDTH] != '0) ||
              (axil_req_i.w_strb != '1);
          state_q <= SlaveExecute;
        end

        SlaveReadAccept: begin
          write_q <= 1'b0;
          prefer_read_q <= 1'b0;
          addr_q <= axil_req_i.ar_addr[ADDR_WIDTH-1:0];
          illegal_q     <= (axil_req_i.ar_addr[1:0] != 2'b00) ||
              (axil_req_i.ar_addr[AxilAddrWidth-1:ADDR_WIDTH] != '0);
          state_q <= SlaveExecute;
        end

        SlaveExecute: begin
          if (reg_done_i) begin
            error_q <= reg_error_i;
            rdata_q <= reg_error_i ? '0 : reg_rdata_i;
            state_q <= write_q ? SlaveWriteResponse : SlaveReadResponse;
          end
        end

        SlaveWriteResponse: begin
          if (axil_req_i.b_ready) begin
            state_q <= SlaveIdle;
          end
        end

        SlaveReadResponse: begin
          if (axil_req_i.r_ready) begin
            state_q <= SlaveIdle;
          end
        end

        default: state_q <= SlaveIdle;
      endcase
    end
  end

  // Every ready and valid is a decode of the state register, so all are low
  // while the slave is in reset.
  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = (state_q == SlaveWriteAccept);
    axil_rsp_o.w_ready  = (state_q == SlaveWriteAccept);
    axil_rsp_o.ar_ready = (state_q == SlaveReadAccept);
    axil_rsp_o.b_valid  = (state_q == SlaveWriteResponse);
    axil_rsp_o.b_resp   = error_q ? RespSlverr : RespOkay;
    axil_rsp_o.r_valid  = (state_q == SlaveReadResponse);
    axil_rsp_o.r_resp   = error_q ? RespSlverr : RespOkay;
    axil_rsp_o.r_data   = rdata_q;
  end

  assign reg_valid_o   = (state_q == SlaveExecute);
  assign reg_write_o   = write_q;
  assign reg_addr_o    = addr_q;
  assign reg_wdata_o   = wdata_q;
  assign reg_illegal_o = illegal_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  AcceptOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SlaveWriteAccept) |-> write_pending);

  ReadAcceptOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SlaveReadAccept) |-> read_pending);

  WriteResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid && $stable(
      axil_rsp_o.b_resp
  ));

  ReadResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid && $stable(
      {axil_rsp_o.r_resp, axil_rsp_o.r_data}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
