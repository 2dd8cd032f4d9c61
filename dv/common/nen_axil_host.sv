// Host side of the AXI4-Lite register port: one transaction at a time with random delays and response checks.
module nen_axil_host #(
    parameter int unsigned SEED = 1,
    parameter int unsigned TIMEOUT = 10000
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output nen_pkg::axil_req_t req_o,
    input  nen_pkg::axil_rsp_t rsp_i
);

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  // KNOBS
  int unsigned delay_max = 3;       // cycles before a valid or ready
  bit          fatal_on_mismatch = 1'b1;

  // STATISTICS
  int unsigned writes;
  int unsigned reads;
  int unsigned checks;
  int unsigned mismatches;
  int unsigned violations;
  int unsigned rand_state;
  bit          busy;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned random_delay();
    return (delay_max == 0) ? 0 : next_random() % (delay_max + 1);
  endfunction

  function automatic void mismatch(string what);
    mismatches++;
    if (fatal_on_mismatch) $fatal(1, "axil_host: %s", what);
    else $display("axil_host: mismatch (expected by the test): %s", what);
  endfunction

  function automatic void check_resp(string kind, logic [AxilAddrWidth-1:0] addr, axi_resp_e resp,
                                     axi_resp_e expect_resp);
    checks++;
    if (resp != expect_resp)
      mismatch($sformatf("%s %h: response %s, expected %s", kind, addr, resp.name(), expect_resp.name()));
  endfunction

  initial begin
    rand_state = SEED * 32'h6c078965 + 32'h3;
    if (rand_state == 0) rand_state = 1;
    req_o = '0;
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // WRITE
  // Requests change on the falling edge with blocking writes and handshakes are taken on the rising edge, so the
  // result never depends on the order of nonblocking updates inside one time step.
  task automatic write(input logic [AxilAddrWidth-1:0] addr, input logic [AxilDataWidth-1:0] data,
                       input axi_resp_e expect_resp = RespOkay, input logic [AxilDataWidth/8-1:0] strb = '1);
    int unsigned aw_delay = random_delay();
    int unsigned w_delay = random_delay();
    int unsigned b_delay = random_delay();
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned cycles = 0;
    if (busy) $fatal(1, "axil_host: overlapping calls");
    busy = 1'b1;

    // address and data go up independently, either may lead
    while (!(aw_done && w_done)) begin
      @(negedge clk_i);
      req_o.aw_valid = !aw_done && aw_delay == 0;
      req_o.w_valid  = !w_done && w_delay == 0;
      if (req_o.aw_valid) begin
        req_o.aw_addr = addr;
        req_o.aw_prot = 3'b000;
      end
      if (req_o.w_valid) begin
        req_o.w_data = data;
        req_o.w_strb = strb;
      end
      @(posedge clk_i);
      if (rsp_i.b_valid) violation_note("b_valid before the write was accepted");
      if (req_o.aw_valid && rsp_i.aw_ready) aw_done = 1'b1;
      if (req_o.w_valid && rsp_i.w_ready) w_done = 1'b1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++cycles > TIMEOUT) $fatal(1, "axil_host: write %h not accepted", addr);
    end
    @(negedge clk_i);
    req_o.aw_valid = 1'b0;
    req_o.w_valid  = 1'b0;

    // response, with a random ready delay
    cycles = 0;
    forever begin
      req_o.b_ready = (b_delay == 0);
      @(posedge clk_i);
      if (req_o.b_ready && rsp_i.b_valid) break;
      if (b_delay > 0) b_delay--;
      if (++cycles > TIMEOUT) $fatal(1, "axil_host: no write response for %h", addr);
      @(negedge clk_i);
    end
    writes++;
    check_resp("write", addr, rsp_i.b_resp, expect_resp);
    @(negedge clk_i);
    req_o.b_ready = 1'b0;
    busy = 1'b0;
  endtask

  // READ
  task automatic read(input logic [AxilAddrWidth-1:0] addr, output logic [AxilDataWidth-1:0] data,
                      input axi_resp_e expect_resp = RespOkay);
    int unsigned ar_delay = random_delay();
    int unsigned r_delay = random_delay();
    int unsigned cycles = 0;
    logic [AxilDataWidth-1:0] held_data;
    axi_resp_e held_resp;
    bit waiting = 1'b0;
    if (busy) $fatal(1, "axil_host: overlapping calls");
    busy = 1'b1;

    repeat (ar_delay) @(posedge clk_i);
    @(negedge clk_i);
    req_o.ar_addr  = addr;
    req_o.ar_prot  = 3'b000;
    req_o.ar_valid = 1'b1;
    forever begin
      @(posedge clk_i);
      if (rsp_i.r_valid) violation_note("r_valid before the read was accepted");
      if (rsp_i.ar_ready) break;
      if (++cycles > TIMEOUT) $fatal(1, "axil_host: read %h not accepted", addr);
    end
    @(negedge clk_i);
    req_o.ar_valid = 1'b0;

    // read data must hold while we stall it
    cycles = 0;
    forever begin
      req_o.r_ready = (r_delay == 0);
      @(posedge clk_i);
      if (waiting && !rsp_i.r_valid) violation_note("r_valid dropped before r_ready");
      if (waiting && rsp_i.r_valid && (rsp_i.r_data != held_data || rsp_i.r_resp != held_resp))
        violation_note("read data changed while stalled");
      if (req_o.r_ready && rsp_i.r_valid) break;
      if (rsp_i.r_valid) begin
        waiting   = 1'b1;
        held_data = rsp_i.r_data;
        held_resp = rsp_i.r_resp;
      end
      if (r_delay > 0) r_delay--;
      if (++cycles > TIMEOUT) $fatal(1, "axil_host: no read data for %h", addr);
      @(negedge clk_i);
    end
    data = rsp_i.r_data;
    reads++;
    check_resp("read", addr, rsp_i.r_resp, expect_resp);
    @(negedge clk_i);
    req_o.r_ready = 1'b0;
    busy = 1'b0;
  endtask

  task automatic read_check(input logic [AxilAddrWidth-1:0] addr, input logic [AxilDataWidth-1:0] expect_data,
                            input logic [AxilDataWidth-1:0] mask = '1, input axi_resp_e expect_resp = RespOkay);
    logic [AxilDataWidth-1:0] data;
    read(addr, data, expect_resp);
    checks++;
    if ((data & mask) != (expect_data & mask))
      mismatch($sformatf("read %h: data %h, expected %h under mask %h", addr, data, expect_data, mask));
  endtask

  function automatic void violation_note(string what);
    violations++;
    mismatch(what);
  endfunction

  // no request while in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (req_o.aw_valid || req_o.w_valid || req_o.ar_valid))
      $fatal(1, "axil_host: request raised in reset");
  end

endmodule
