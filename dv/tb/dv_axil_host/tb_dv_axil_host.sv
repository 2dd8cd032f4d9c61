module tb_dv_axil_host;

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  localparam int unsigned Registers = 16;
  localparam int unsigned Transactions = 400;
  localparam realtime TbHalfPeriod = 1302.083ps;
  localparam longint TbWatchdogCycles = 384_000;  // 1 ms
  localparam int unsigned TbRandomSeed = 32'h0bad_cafe;

  `include "dv/common/nen_tb_base.svh"
  `include "dv/common/nen_tb_check.svh"

  axil_req_t req;
  axil_rsp_t rsp;

  nen_axil_host #(
      .SEED(11)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (req),
      .rsp_i (rsp)
  );

  // REGISTER FILE SLAVE
  // Sixteen words at 0x00 to 0x3c, SLVERR elsewhere, random ready and response delays.
  logic [31:0] regs[Registers];
  logic        have_aw;
  logic        have_w;
  logic [31:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [3:0]  w_strb_q;
  int unsigned b_wait;
  int unsigned r_wait;
  logic        r_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      have_aw = 1'b0;
      have_w = 1'b0;
      r_pending = 1'b0;
      for (int r = 0; r < Registers; r++) regs[r] = '0;
    end else begin
      automatic axil_rsp_t next = rsp;
      if (req.aw_valid && rsp.aw_ready) begin
        have_aw = 1'b1;
        aw_addr_q = req.aw_addr;
      end
      if (req.w_valid && rsp.w_ready) begin
        have_w = 1'b1;
        w_data_q = req.w_data;
        w_strb_q = req.w_strb;
      end
      if (rsp.b_valid && req.b_ready) next.b_valid = 1'b0;
      if (have_aw && have_w && !rsp.b_valid && !next.b_valid) begin
        if (b_wait > 0) begin
          b_wait--;
        end else begin
          next.b_valid = 1'b1;
          if (aw_addr_q < 32'h40 && aw_addr_q[1:0] == 2'b00) begin
            for (int s = 0; s < 4; s++) if (w_strb_q[s]) regs[aw_addr_q[5:2]][8*s+:8] = w_data_q[8*s+:8];
            next.b_resp = RespOkay;
          end else begin
            next.b_resp = RespSlverr;
          end
          have_aw = 1'b0;
          have_w = 1'b0;
          b_wait = next_random() % 4;
        end
      end

      if (req.ar_valid && rsp.ar_ready) begin
        r_pending = 1'b1;
        r_wait = next_random() % 4;
        next.r_data = (req.ar_addr < 32'h40) ? regs[req.ar_addr[5:2]] : 32'hdead_beef;
        next.r_resp = (req.ar_addr < 32'h40 && req.ar_addr[1:0] == 2'b00) ? RespOkay : RespSlverr;
      end
      if (rsp.r_valid && req.r_ready) begin
        next.r_valid = 1'b0;
        r_pending = 1'b0;
      end else if (r_pending && !rsp.r_valid) begin
        if (r_wait > 0) r_wait--;
        else next.r_valid = 1'b1;
      end

      next.aw_ready = !have_aw && !(req.aw_valid && rsp.aw_ready) && (next_random() % 3 != 0);
      next.w_ready = !have_w && !(req.w_valid && rsp.w_ready) && (next_random() % 3 != 0);
      next.ar_ready = !r_pending && !(req.ar_valid && rsp.ar_ready) && (next_random() % 3 != 0);
      rsp <= next;
    end
  end

  // STIMULUS
  logic [31:0] shadow[Registers];

  initial begin
    logic [31:0] data;
    int unsigned mismatches_before;
    rst_n = 1'b0;
    for (int r = 0; r < Registers; r++) shadow[r] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < Transactions; n++) begin
      automatic int unsigned pick = next_random() % 10;
      automatic logic [31:0] addr = 32'((next_random() % Registers) * 4);
      automatic logic [31:0] value = next_random();
      automatic logic [3:0] strb = (next_random() % 3 == 0) ? 4'(next_random()) : 4'hf;
      if (pick < 4) begin
        u_host.write(addr, value, RespOkay, strb);
        for (int s = 0; s < 4; s++) if (strb[s]) shadow[addr[5:2]][8*s+:8] = value[8*s+:8];
      end else if (pick < 8) begin
        u_host.read_check(addr, shadow[addr[5:2]]);
      end else if (pick == 8) begin
        u_host.write(32'h100 + addr, value, RespSlverr);
      end else begin
        u_host.read(32'h80 + addr, data, RespSlverr);
      end
      if (n == 200) u_host.delay_max = 0;
    end
    check(u_host.checks > Transactions, "host counted too few checks");
    check(u_host.mismatches == 0, "legal traffic gave mismatches");

    // the host must notice a wrong value and a wrong response
    u_host.fatal_on_mismatch = 1'b0;
    mismatches_before = u_host.mismatches;
    u_host.read_check(32'h4, ~shadow[1]);
    check(u_host.mismatches == mismatches_before + 1, "wrong read data not caught");
    u_host.write(32'h200, 32'h1, RespOkay);
    check(u_host.mismatches == mismatches_before + 2, "wrong write response not caught");
    u_host.read(32'h8, data, RespSlverr);
    check(u_host.mismatches == mismatches_before + 3, "wrong read response not caught");
    check(data == shadow[2], "read data after a response mismatch");

    // access in the first cycle after a reset
    u_host.fatal_on_mismatch = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    for (int r = 0; r < Registers; r++) shadow[r] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    u_host.delay_max = 0;
    u_host.read_check(32'hc, 32'h0);
    u_host.write(32'hc, 32'h1234_5678);
    u_host.read_check(32'hc, 32'h1234_5678);

    $display("checks %0d, failures %0d, host checks %0d", checks, failures, u_host.checks);
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
