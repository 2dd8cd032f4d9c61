// Both register blocks alone against their C headers, on a clock of their own that starts with start_i.
`timescale 1ns / 1ps

module regs_block_check (
    input  logic            start_i,
    output logic            done_o,
    output longint unsigned checks_o
);
  import nen_pkg::*;

  localparam int unsigned Rings = 4;
  localparam longint unsigned WatchdogCycles = 5_000_000;

  // header table through DPI, where a ring size below 7 is refused
  `define NEN_REG_WALK_LEGAL(name, value) \
    (name.substr(0, 8) == "RING_SIZE" ? 32'(7 + $urandom_range(0, 24)) : value)
  `include "dv/common/nen_reg_walk.svh"
  `NEN_REG_TABLE(nen_reg)

  import "DPI-C" function int unsigned nen_int_bit(
    int which,
    int ring
  );

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  initial begin
    wait (start_i);
    forever #1 clk = !clk;
  end

  // ==========================================================================
  // DUT AND HOST
  // ==========================================================================
  axil_req_t host_req;
  axil_req_t manual_req = '0;
  bit manual = 0;
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  logic [2:0] irq;
  time_cfg_t time_cfg;
  time_commit_t time_commit;
  time_status_t time_status = '0;
  ring_cfg_t ring_cfg[Rings];
  ring_status_t ring_status[Rings];
  logic cmd_push;
  nco_cmd_t cmd;
  logic cmd_push_done = 1'b0;
  logic cmd_push_ok = 1'b0;
  logic cmd_status_valid = 1'b0;
  cmd_status_t cmd_status = '0;
  logic cmd_status_pop;
  cmd_level_t cmd_level = '0;
  logic cmd_status_event = 1'b0;
  logic cmd_reject_event = 1'b0;

  assign axil_req = manual ? manual_req : host_req;

  initial begin
    for (int r = 0; r < Rings; r++) ring_status[r] = '0;
  end

  nen_axil_host #(
      .SEED(9)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_ni || manual),
      .req_o (host_req),
      .rsp_i (axil_rsp)
  );

  nen_regs #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .axil_req_i        (axil_req),
      .axil_rsp_o        (axil_rsp),
      .irq_o             (irq),
      .time_cfg_o        (time_cfg),
      .time_commit_o     (time_commit),
      .time_status_i     (time_status),
      .ring_cfg_o        (ring_cfg),
      .ring_status_i     (ring_status),
      .cmd_push_o        (cmd_push),
      .cmd_o             (cmd),
      .cmd_push_done_i   (cmd_push_done),
      .cmd_push_ok_i     (cmd_push_ok),
      .cmd_status_valid_i(cmd_status_valid),
      .cmd_status_i      (cmd_status),
      .cmd_status_pop_o  (cmd_status_pop),
      .cmd_level_i       (cmd_level),
      .cmd_status_event_i(cmd_status_event),
      .cmd_reject_event_i(cmd_reject_event)
  );

  longint unsigned cycles = 0;

  // the channel register block, checked after this one
  logic chan_start = 1'b0;
  logic chan_done;

  regs_chan_check u_chan (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .start_i(chan_start),
      .done_o (chan_done)
  );

  always @(negedge rst_ni) resets++;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ==========================================================================
  // COMMAND QUEUE MODEL
  // ==========================================================================
  // Answers each push after a few cycles, accepting it unless full is set,
  // and counts the pops it sees.
  bit queue_full = 0;
  int unsigned resets = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  nco_cmd_t last_pushed;
  int unsigned commits = 0;
  time_commit_t last_commit;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (cmd_push) begin
        pushes++;
        last_pushed = cmd;
        fork
          begin
            int unsigned generation;
            generation = resets;
            repeat ($urandom_range(1, 6)) @(negedge clk);
            // a reset of the block discards the push
            if (generation == resets && rst_ni) begin
              cmd_push_ok   = !queue_full;
              cmd_push_done = 1'b1;
              @(negedge clk);
              cmd_push_done = 1'b0;
            end
          end
        join_none
      end
      if (cmd_status_pop) pops++;
      if (time_commit != '0) begin
        commits++;
        last_commit = time_commit;
      end
    end
  end

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    logic [31:0] data;
    int unsigned count;

    done_o   = 1'b0;
    checks_o = 0;
    wait (start_i);
    $urandom(13);
    tick(3);
    rst_ni = 1'b1;
    tick(2);

    // EVERY REGISTER OF THE HEADER
    // Reset value and access type as the header states them.
    count = reg_count();
    if (count < 80) $fatal(1, "header lists only %0d registers", count);
    walk_in_mask = 1'b1;
    walk_volatile_live = 1'b1;
    reg_walk_all();

    // ADDRESS SCAN
    reg_scan(32'h1000, 32'h1f4, 32'h1_0000);
    rd(32'h0001_0000, data, RespSlverr);
    rd(32'h8000_0010, data, RespSlverr);
    wr(32'h0001_0108, 32'h1, RespSlverr);
    // misaligned and partial accesses
    rd(reg_at("TIME_RATE") + 1, data, RespSlverr);
    wr(reg_at("TIME_RATE") + 2, 32'h1234_5678, RespSlverr);
    u_host.write(reg_at("TIME_RATE"), 32'h1234_5678, RespSlverr, 4'b0011);
    rd_check(reg_at("TIME_RATE"), 32'h2000_0000);

    // TIME SETTINGS REACH nen_time
    wr(reg_at("TIME_RATE"), 32'h2000_1234);
    wr(reg_at("TIME_STEP_FRAC"), 32'h8000_0000);
    wr(reg_at("TIME_STEP_LO"), 32'hffff_fffe);
    wr(reg_at("TIME_STEP_HI"), 32'hffff_ffff);
    wr(reg_at("PPS_INSTANT_LO"), 32'd48_000_000);
    wr(reg_at("PPS_OFFSET_LO"), 32'h4000_0000);
    wr(reg_at("PPS_OFFSET_HI"), 32'hffff_ffff);
    wr(reg_at("PPS_PERIOD_HI"), 32'd48_000_000);
    wr(reg_at("PPS_PULSE"), 32'd1000);
    wr(reg_at("TIME_CTRL"), 32'h3);
    wr(reg_at("EVENT_CTRL"), 32'h0000_6205);
    wr(reg_at("EPOCH_FIRST_HI"), 32'h1);
    wr(reg_at("EPOCH_PERIOD"), 32'd48_000);
    wr(reg_at("EPOCH_BAND1_OFFSET"), -32'sd7);
    if (time_cfg.rate != 32'h2000_1234 || time_cfg.phase_step != 96'hffff_ffff_ffff_fffe_8000_0000 ||
        time_cfg.pps_instant != {32'h0, 32'd48_000_000, 32'h0} ||
        time_cfg.pps_offset != 64'hffff_ffff_4000_0000 ||
        time_cfg.pps_period != {32'd48_000_000, 32'h0} || time_cfg.pps_pulse != 1000 ||
        !time_cfg.pps_enable || !time_cfg.epoch_enable || time_cfg.event_enable != 4'b0101 ||
        time_cfg.event_edge[0] != EdgeBoth || time_cfg.event_edge[1] != EdgeRising ||
        time_cfg.event_edge[2] != EdgeBoth || time_cfg.event_edge[3] != EdgeFalling ||
        time_cfg.epoch_first != 64'h1_0000_0000 || time_cfg.epoch_period != 48_000 ||
        time_cfg.epoch_band1_offset != -7) begin
      $fatal(1, "time settings not passed on: %p", time_cfg);
    end
    checks++;
    // each commit bit becomes one strobe
    for (int b = 0; b < 4; b++) begin
      count = commits;
      wr(reg_at("TIME_COMMIT"), 32'(1) << b);
      if (commits != count + 1) $fatal(1, "commit strobe");
      case (b)
        0:
        if (!last_commit.rate || last_commit.phase || last_commit.pps || last_commit.epoch)
          $fatal(1, "rate commit");
        1:
        if (!last_commit.phase || last_commit.rate || last_commit.pps || last_commit.epoch)
          $fatal(1, "phase commit");
        2:
        if (!last_commit.pps || last_commit.rate || last_commit.phase || last_commit.epoch)
          $fatal(1, "PPS commit");
        default:
        if (!last_commit.epoch || last_commit.rate || last_commit.phase || last_commit.pps)
          $fatal(1, "epoch commit");
      endcase
      checks++;
    end
    // the time base is captured by a write and read back in three words
    time_status.now = 96'h0123_4567_89ab_cdef_0246_8ace;
    wr(reg_at("TIME_CAPTURE"), 32'h0);
    time_status.now = '0;
    rd_check(reg_at("TIME_NOW_FRAC"), 32'h0246_8ace);
    rd_check(reg_at("TIME_NOW_LO"), 32'h89ab_cdef);
    rd_check(reg_at("TIME_NOW_HI"), 32'h0123_4567);

    // STATUS REGISTERS FOLLOW THEIR SOURCES
    time_status.pps_error = 32'h1357_9bdf;
    time_status.pps_late = 1'b1;
    time_status.pps_count = 32'd77;
    time_status.pps_time = 96'h1111_2222_3333_4444_5555_6666;
    time_status.pps_next = 96'h7777_8888_9999_aaaa_bbbb_cccc;
    time_status.event_dropped = 32'd9;
    rd_check(reg_at("PPS_ERROR"), 32'h1357_9bdf);
    rd_check(reg_at("PPS_STATUS"), 32'h1);
    rd_check(reg_at("PPS_COUNT"), 32'd77);
    rd_check(reg_at("PPS_TIME_FRAC"), 32'h5555_6666);
    rd_check(reg_at("PPS_TIME_LO"), 32'h3333_4444);
    rd_check(reg_at("PPS_TIME_HI"), 32'h1111_2222);
    rd_check(reg_at("PPS_NEXT_FRAC"), 32'hbbbb_cccc);
    rd_check(reg_at("PPS_NEXT_LO"), 32'h9999_aaaa);
    rd_check(reg_at("PPS_NEXT_HI"), 32'h7777_8888);
    rd_check(reg_at("EVENT_DROPPED"), 32'd9);
    for (int r = 0; r < Rings; r++) begin
      ring_status[r].state = ring_state_e'(r % 3);
      ring_status[r].busy = r[0];
      ring_status[r].error = axi_resp_e'(r);
      ring_status[r].wr_ptr = 32'h40 * (r + 1);
      ring_status[r].seq_num = 16'(1000 + r);
      ring_status[r].dropped = 32'(r * 5);
    end
    for (int r = 0; r < Rings; r++) begin
      rd_check(reg_at($sformatf("RING_WR_PTR(%0d)", r)), 32'h40 * (r + 1));
      rd_check(reg_at($sformatf("RING_STATUS(%0d)", r)), {
               16'(1000 + r), 10'b0, 2'(r), 1'b0, r[0], 2'(r % 3)});
      rd_check(reg_at($sformatf("RING_DROPPED(%0d)", r)), 32'(r * 5));
    end
    cmd_level = '{queued: 8'd3, reserved: 8'd10, statuses: 8'd7};
    rd_check(reg_at("CMD_LEVEL"), 32'h0007_0a03);

    // RING SETTINGS AND THEIR LOCKS
    for (int r = 0; r < Rings; r++) ring_status[r] = '0;
    wr(reg_at("RING_BASE_LO(2)"), 32'h1234_5678);
    wr(reg_at("RING_BASE_HI(2)"), 32'h0000_0009);
    wr(reg_at("RING_SIZE(2)"), 32'd12);
    wr(reg_at("RING_SIZE(2)"), 32'd6, RespSlverr);
    wr(reg_at("RING_SIZE(2)"), 32'd32, RespSlverr);
    wr(reg_at("RING_RD_PTR(2)"), 32'h0000_0fff);
    rd_check(reg_at("RING_RD_PTR(2)"), 32'h0000_0fc0);
    wr(reg_at("RING_CTRL(2)"), 32'h1);
    if (!ring_cfg[2].enable || ring_cfg[2].base != 64'h9_1234_5640 || ring_cfg[2].size_log2 != 12 ||
        ring_cfg[2].rd_ptr != 32'hfc0) begin
      $fatal(1, "ring settings not passed on: %p", ring_cfg[2]);
    end
    wr(reg_at("RING_BASE_LO(2)"), 32'h0, RespSlverr);
    wr(reg_at("RING_SIZE(2)"), 32'd13, RespSlverr);
    wr(reg_at("RING_RD_PTR(2)"), 32'h40);
    wr(reg_at("RING_CTRL(2)"), 32'h0);
    ring_status[2].busy = 1'b1;
    wr(reg_at("RING_BASE_HI(2)"), 32'h0, RespSlverr);
    wr(reg_at("RING_CTRL(2)"), 32'h1, RespSlverr);
    wr(reg_at("RING_CTRL(2)"), 32'h0);
    ring_status[2].busy = 1'b0;
    wr(reg_at("RING_CTRL(2)"), 32'h1);
    wr(reg_at("RING_CTRL(2)"), 32'h0);
    rd_check(reg_at("RING_BASE_LO(2)"), 32'h1234_5640);
    checks++;

    // COMMAND PUSH AND STATUS POP
    wr(reg_at("CMD_CTRL"), 32'hbeef_2745);
    wr(reg_at("CMD_INDEX_LO"), 32'h0000_1000);
    wr(reg_at("CMD_INDEX_HI"), 32'h0000_0002);
    wr(reg_at("CMD_CARR_STEP"), 32'h8765_4321);
    wr(reg_at("CMD_CODE_STEP_LO"), 32'h1111_1111);
    wr(reg_at("CMD_CODE_STEP_HI"), 32'hffff_2222);
    wr(reg_at("CMD_CARR_ADJUST"), 32'hffff_fff0);
    wr(reg_at("CMD_CODE_ADJUST_LO"), 32'h0);
    wr(reg_at("CMD_CODE_ADJUST_HI"), 32'hfffe_0000);
    wr(reg_at("CMD_PUSH"), 32'h0);
    if (pushes != 1 || last_pushed.channel != 7'h45 || last_pushed.tag != 16'hbeef ||
        !last_pushed.set_carr_step || !last_pushed.set_code_step || !last_pushed.set_mode ||
        last_pushed.mode != ModeHybrid || last_pushed.index != 64'h2_0000_1000 ||
        last_pushed.carr_step != 32'h8765_4321 || last_pushed.code_step != 48'h2222_1111_1111 ||
        last_pushed.carr_adjust != -16 || last_pushed.code_adjust != -(51'sd1 << 49)) begin
      $fatal(1, "pushed command %p", last_pushed);
    end
    queue_full = 1;
    wr(reg_at("CMD_PUSH"), 32'h0, RespSlverr);
    queue_full = 0;
    wr(reg_at("CMD_PUSH"), 32'h0);
    if (pushes != 3) $fatal(1, "%0d pushes", pushes);
    wr(reg_at("CMD_STATUS_POP"), 32'h0, RespSlverr);
    cmd_status = '{
        tag: 16'h1234,
        channel: 7'd70,
        status: CmdNotAfterPrevious,
        index: 64'h5_0000_0006
    };
    cmd_status_valid = 1'b1;
    rd_check(reg_at("CMD_STATUS"), 32'h1234_4621);
    rd_check(reg_at("CMD_STATUS_INDEX_LO"), 32'h0000_0006);
    rd_check(reg_at("CMD_STATUS_INDEX_HI"), 32'h0000_0005);
    wr(reg_at("CMD_STATUS_POP"), 32'h0);
    if (pops != 1) $fatal(1, "%0d pops", pops);
    cmd_status_valid = 1'b0;
    rd_check(reg_at("CMD_STATUS"), 32'h0);
    checks++;

    // INTERRUPTS
    // Each source sets its sticky bit, the enabled bits drive their line, and a
    // write of ones clears them unless the source fires in the same cycle.
    for (int which = 0; which < 8; which++) begin
      for (int r = 0; r < ((which >= 3 && which <= 5) ? Rings : 1); r++) begin
        logic [31:0] bit_mask;
        int unsigned line;
        bit_mask = nen_int_bit(which, r);
        line = (which < 3) ? 0 : ((which < 6) ? 1 : 2);
        @(negedge clk);
        case (which)
          0: time_status.pps_edge = 1'b1;
          1: time_status.event_seen[r] = 1'b1;
          2: time_status.event_drop = 1'b1;
          3: ring_status[r].written = 1'b1;
          4: ring_status[r].drop = 1'b1;
          5: ring_status[r].halt = 1'b1;
          6: cmd_status_event = 1'b1;
          default: cmd_reject_event = 1'b1;
        endcase
        @(negedge clk);
        time_status.pps_edge = 1'b0;
        time_status.event_seen = '0;
        time_status.event_drop = 1'b0;
        ring_status[r].written = 1'b0;
        ring_status[r].drop = 1'b0;
        ring_status[r].halt = 1'b0;
        cmd_status_event = 1'b0;
        cmd_reject_event = 1'b0;
        tick(2);
        rd_check(reg_at("INT_STATUS"), bit_mask);
        rd_check(reg_at("INT_PENDING"), 32'h0);
        if (irq != 3'b000) $fatal(1, "interrupt without enable");
        wr(reg_at("INT_ENABLE"), bit_mask);
        if (irq != 3'(1 << line)) $fatal(1, "source %0d ring %0d: lines %b", which, r, irq);
        rd_check(reg_at("INT_PENDING"), bit_mask);
        wr(reg_at("INT_STATUS"), bit_mask);
        rd_check(reg_at("INT_STATUS"), 32'h0);
        if (irq != 3'b000) $fatal(1, "line stays up after clear");
        wr(reg_at("INT_ENABLE"), 32'h0);
        checks++;
      end
    end
    // a set in the cycle of the clear wins
    wr(reg_at("INT_ENABLE"), 32'hffff_ffff);
    fork
      wr(reg_at("INT_STATUS"), 32'hffff_ffff);
      begin
        @(negedge clk);
        while (!(u_dut.do_write && u_dut.req_addr == 16'(reg_at("INT_STATUS")))) @(negedge clk);
        time_status.pps_edge = 1'b1;
        @(negedge clk);
        time_status.pps_edge = 1'b0;
      end
    join
    rd_check(reg_at("INT_STATUS"), nen_int_bit(0, 0));
    if (irq != 3'b001) $fatal(1, "set lost against a clear");
    wr(reg_at("INT_STATUS"), 32'hffff_ffff);
    wr(reg_at("INT_ENABLE"), 32'h0);

    // RESET IN MID-TRANSACTION
    // A write is held in the middle of its handshake when the reset comes. All
    // ready and valid outputs are low during reset, and a read raised in the
    // first cycle after it is answered.
    wr(reg_at("TIME_RATE"), 32'h3000_0000);
    manual = 1;
    @(negedge clk);
    manual_req = '0;
    manual_req.aw_addr = reg_at("TIME_RATE");
    manual_req.aw_valid = 1'b1;
    manual_req.w_data = 32'h4444_4444;
    manual_req.w_strb = '1;
    manual_req.w_valid = 1'b1;
    @(posedge clk);
    #0.2 rst_ni = 1'b0;
    manual_req = '0;
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      if (axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.ar_ready || axil_rsp.b_valid ||
          axil_rsp.r_valid || irq != 0 || time_commit != '0 || cmd_push) begin
        $fatal(1, "bus active in reset");
      end
      checks++;
    end
    manual_req.ar_addr = reg_at("TIME_RATE");
    manual_req.ar_valid = 1'b1;
    manual_req.r_ready = 1'b1;
    rst_ni = 1'b1;
    count = 0;
    // ARREADY seen at a falling edge completes the handshake at the next rising
    // edge, so ARVALID is dropped one falling edge later
    while (!axil_rsp.ar_ready) begin
      @(negedge clk);
      if (++count > 20) $fatal(1, "read after reset not accepted");
    end
    @(negedge clk);
    manual_req.ar_valid = 1'b0;
    while (!axil_rsp.r_valid) begin
      @(negedge clk);
      if (++count > 20) $fatal(1, "read after reset not answered");
    end
    if (axil_rsp.r_data != 32'h2000_0000 || axil_rsp.r_resp != RespOkay) begin
      $fatal(1, "read after reset: %h %s", axil_rsp.r_data, axil_rsp.r_resp.name());
    end
    @(negedge clk);
    manual_req = '0;
    manual = 0;
    checks++;

    // a reset while a push waits for the queue
    wr(reg_at("CMD_CTRL"), 32'h0001_0001);
    fork
      u_host.write(reg_at("CMD_PUSH"), 32'h0, RespOkay);
      begin
        while (!cmd_push) @(posedge clk);
        manual = 1;
        manual_req = '0;
        #0.3 rst_ni = 1'b0;
      end
    join_any
    disable fork;
    u_host.busy  = 0;
    u_host.req_o = '0;
    tick(3);
    rst_ni = 1'b1;
    manual = 0;
    rd_check(reg_at("CMD_CTRL"), 32'h0);
    wr(reg_at("INT_ENABLE"), 32'h5);
    rd_check(reg_at("INT_ENABLE"), 32'h5);

    chan_start = 1'b1;
    wait (chan_done);
    checks += u_chan.checks;

    $display("regs_map: %0d registers in the header, %0d checks of both blocks, %0d cycles",
             reg_count(), checks, cycles);
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
