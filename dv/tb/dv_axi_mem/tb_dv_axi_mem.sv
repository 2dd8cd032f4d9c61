module tb_dv_axi_mem;

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  localparam int unsigned Bursts = 300;
  localparam longint unsigned Window = 64'h1_0000;
  localparam realtime TbHalfPeriod = 1302.083ps;
  localparam longint TbWatchdogCycles = 768_000;  // 2 ms
  localparam int unsigned TbRandomSeed = 32'h1234_5678;

  `include "dv/common/nen_tb_base.svh"
  `include "dv/common/nen_tb_check.svh"

  axi_req_t req;
  axi_rsp_t rsp;

  // Each channel has its own variables because Verilator can lose a field written by NBA from two processes.
  axi_req_t aw_drive;
  axi_req_t w_drive;
  logic     b_ready;

  always_comb begin
    req = aw_drive;
    req.w_data = w_drive.w_data;
    req.w_strb = w_drive.w_strb;
    req.w_last = w_drive.w_last;
    req.w_valid = w_drive.w_valid;
    req.b_ready = b_ready;
  end

  nen_axi_mem #(
      .SEED(3)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  // BURST PLAN
  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    int unsigned             len;
    axi_resp_e               resp;
    logic [AxiDataWidth-1:0] data[16];
    logic [15:0]             strb[16];
  } plan_t;

  plan_t       plan[Bursts];
  logic [AxiDataWidth-1:0] expected[longint unsigned];
  int unsigned aw_sent;
  int unsigned w_sent;
  int unsigned b_seen;

  function automatic void make_plan();
    for (int n = 0; n < Bursts; n++) begin
      longint unsigned beat = next_random() % (Window / 16);
      int unsigned len = next_random() % 16;
      int unsigned room = 256 - int'(beat % 256);  // beats left in the 4 KB page
      if (len + 1 > room) len = room - 1;
      plan[n].id = AxiIdWidth'(next_random());
      plan[n].addr = beat * 16;
      plan[n].len = len;
      plan[n].resp = RespOkay;
      for (int k = 0; k < 16; k++) begin
        plan[n].data[k] = {next_random(), next_random(), next_random(), next_random()};
        plan[n].strb[k] = (next_random() % 4 == 0) ? 16'(next_random()) : 16'hffff;
      end
    end
    plan[17].resp = RespSlverr;
    plan[33].resp = RespDecerr;
    plan[120].resp = RespSlverr;
  endfunction

  // ADDRESS, DATA AND RESPONSE THREADS
  // Requests change on the falling edge with blocking writes and handshakes are taken on the rising edge, so no
  // process depends on the order of nonblocking updates inside a time step. The W thread may run ahead of AW, which
  // AXI4 allows.
  task automatic send_aw();
    for (int n = 0; n < Bursts; n++) begin
      repeat (next_random() % 3) @(posedge clk);
      while (aw_sent - b_seen >= 4) @(posedge clk);
      @(negedge clk);
      aw_drive.aw_id = plan[n].id;
      aw_drive.aw_addr = plan[n].addr;
      aw_drive.aw_len = 8'(plan[n].len);
      aw_drive.aw_size = 3'd4;
      aw_drive.aw_burst = 2'b01;
      aw_drive.aw_valid = 1'b1;
      do @(posedge clk); while (!rsp.aw_ready);
      aw_sent++;
      @(negedge clk);
      aw_drive.aw_valid = 1'b0;
    end
  endtask

  task automatic send_w();
    for (int n = 0; n < Bursts; n++) begin
      for (int k = 0; k <= plan[n].len; k++) begin
        @(negedge clk);
        if (next_random() % 4 == 0) begin
          w_drive.w_valid = 1'b0;
          @(negedge clk);
        end
        while (n > int'(aw_sent) + 2) @(negedge clk);
        w_drive.w_data = plan[n].data[k];
        w_drive.w_strb = plan[n].strb[k];
        w_drive.w_last = (k == plan[n].len);
        w_drive.w_valid = 1'b1;
        do @(posedge clk); while (!rsp.w_ready);
      end
      w_sent++;
    end
    @(negedge clk);
    w_drive.w_valid = 1'b0;
  endtask

  task automatic take_b();
    while (b_seen < Bursts) begin
      @(negedge clk);
      b_ready = (next_random() % 3 != 0);
      @(posedge clk);
      if (b_ready && rsp.b_valid) begin
        check(rsp.b_id == plan[b_seen].id, $sformatf("burst %0d: b_id %h, expected %h", b_seen, rsp.b_id,
                                                     plan[b_seen].id));
        check(rsp.b_resp == plan[b_seen].resp, $sformatf("burst %0d: response %s, expected %s", b_seen,
                                                         rsp.b_resp.name(), plan[b_seen].resp.name()));
        b_seen++;
      end
    end
    @(negedge clk);
    b_ready = 1'b0;
  endtask

  // one burst with every field under our control, for the rule checks
  task automatic raw_burst(logic [AxiAddrWidth-1:0] addr, int unsigned len, logic [1:0] burst,
                           int unsigned beats, int unsigned last_at);
    @(negedge clk);
    aw_drive.aw_id = '0;
    aw_drive.aw_addr = addr;
    aw_drive.aw_len = 8'(len);
    aw_drive.aw_size = 3'd4;
    aw_drive.aw_burst = burst;
    aw_drive.aw_valid = 1'b1;
    do @(posedge clk); while (!rsp.aw_ready);
    @(negedge clk);
    aw_drive.aw_valid = 1'b0;
    for (int k = 0; k < beats; k++) begin
      w_drive.w_data = '0;
      w_drive.w_strb = '1;
      w_drive.w_last = (k == last_at);
      w_drive.w_valid = 1'b1;
      do @(posedge clk); while (!rsp.w_ready);
      @(negedge clk);
    end
    w_drive.w_valid = 1'b0;
    b_ready = 1'b1;
    repeat (20) @(negedge clk);
    b_ready = 1'b0;
  endtask

  task automatic expect_violations(int unsigned start_count, int unsigned added, string what);
    check(u_mem.violations == start_count + added, $sformatf("%s: %0d rule breaks flagged, expected %0d", what,
                                                        u_mem.violations - start_count, added));
  endtask

  // one burst that breaks one rule
  task automatic rule_break(logic [AxiAddrWidth-1:0] addr, int unsigned len, logic [1:0] burst,
                            int unsigned beats, int unsigned last_at, string what);
    int unsigned start_count = u_mem.violations;
    raw_burst(addr, len, burst, beats, last_at);
    expect_violations(start_count, 1, what);
  endtask

  // STIMULUS
  initial begin
    int unsigned v;
    longint unsigned key;
    aw_drive = '0;
    w_drive = '0;
    b_ready = 1'b0;
    rst_n = 1'b0;
    make_plan();
    u_mem.aw_ready_permille = 600;
    u_mem.w_ready_permille = 700;
    u_mem.b_delay_max = 5;
    u_mem.inject_error(17, RespSlverr);
    u_mem.inject_error(33, RespDecerr);
    u_mem.error_lo = plan[120].addr;
    u_mem.error_hi = plan[120].addr;
    for (int n = 0; n < Bursts; n++) begin
      if (n != 120 && plan[n].addr == plan[120].addr) plan[n].resp = RespSlverr;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      send_aw();
      send_w();
      take_b();
    join

    // expected memory, applying strobes of every accepted burst in order
    for (int n = 0; n < Bursts; n++) begin
      if (plan[n].resp != RespOkay) continue;
      for (int k = 0; k <= plan[n].len; k++) begin
        automatic longint unsigned beat_key = longint'(plan[n].addr) / 16 + longint'(k);
        automatic logic [AxiDataWidth-1:0] old = expected.exists(beat_key) ? expected[beat_key] : '0;
        for (int s = 0; s < 16; s++) if (plan[n].strb[k][s]) old[8*s+:8] = plan[n].data[k][8*s+:8];
        expected[beat_key] = old;
      end
    end
    if (expected.first(key)) begin
      do begin
        check(u_mem.read_beat(key * 16) == expected[key], $sformatf("beat at %h: %h, expected %h", key * 16,
                                                                    u_mem.read_beat(key * 16), expected[key]));
      end while (expected.next(key));
    end
    check(u_mem.completed.size() == Bursts, "completed list incomplete");
    check(u_mem.error_responses == count_errors(), "error count");
    check(u_mem.violations == 0, "a legal stream was flagged");
    check(u_mem.outstanding == 0, "writes left outstanding");

    // RULE CHECKS
    u_mem.fatal_on_violation = 1'b0;
    u_mem.aw_ready_permille = 1000;
    u_mem.w_ready_permille = 1000;
    u_mem.error_lo = '1;
    u_mem.error_hi = '0;
    rule_break(64'h2000, 3, 2'b00, 4, 3, "FIXED burst");
    rule_break(64'h2fc0, 7, 2'b01, 8, 7, "4 KB crossing");
    rule_break(64'h3000, 16, 2'b01, 17, 16, "len 16");
    rule_break(64'h3400, 3, 2'b01, 3, 2, "early w_last");
    rule_break(64'h3408, 0, 2'b01, 1, 0, "unaligned address");

    // valid withdrawn before ready
    v = u_mem.violations;
    u_mem.aw_ready_permille = 0;
    repeat (2) @(negedge clk);
    aw_drive.aw_addr = 64'h4000;
    aw_drive.aw_len = 8'd0;
    aw_drive.aw_burst = 2'b01;
    aw_drive.aw_valid = 1'b1;
    @(negedge clk);
    aw_drive.aw_valid = 1'b0;
    repeat (2) @(negedge clk);
    expect_violations(v, 1, "aw_valid dropped");

    // a request while the slave is in reset
    v = u_mem.violations;
    rst_n = 1'b0;
    w_drive.w_valid = 1'b1;
    @(negedge clk);
    @(negedge clk);
    w_drive.w_valid = 1'b0;
    @(negedge clk);
    check(u_mem.violations >= v + 1, "valid in reset not flagged");
    check(rsp.aw_ready == 1'b0 && rsp.w_ready == 1'b0 && rsp.b_valid == 1'b0, "slave not quiet in reset");

    $display("checks %0d, failures %0d", checks, failures);
    if (failures == 0) $display("PASS");
    $finish;
  end

  function automatic int unsigned count_errors();
    int unsigned c = 0;
    for (int n = 0; n < Bursts; n++) if (plan[n].resp != RespOkay) c++;
    return c;
  endfunction

endmodule
