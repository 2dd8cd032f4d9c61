// Every register of the tracking header against the lock unit's register block, with SLVERR cases and interrupts.
`timescale 1ns / 1ps

module tb_lock_regs;
  import nen_pkg::*;

  localparam int unsigned Channels = nen_channels(NEN_CFG_DEFAULT);
  localparam int unsigned TbHalfPeriod = 1;
  localparam longint unsigned TbWatchdogCycles = 600_000;
  localparam int unsigned TbHostSeed = 17;

  `define NEN_TB_HOST
  `include "dv/common/nen_tb_base.svh"

  `include "dv/common/nen_reg_walk.svh"
  `NEN_REG_TABLE(track_reg)

  import "DPI-C" function int unsigned track_base();
  import "DPI-C" function int unsigned track_limit(int which);
  import "DPI-C" function int unsigned track_int_bit(int which);

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic dump_valid = 1'b0;
  logic dump_ready;
  dump_t dump = '0;
  logic rec_valid;
  record_t rec;
  epoch_status_t epoch_status = '0;
  logic [Channels-1:0] locked;
  logic irq;

  nen_lock #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dump_valid_i  (dump_valid),
      .dump_ready_o  (dump_ready),
      .dump_i        (dump),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (1'b1),
      .rec_o         (rec),
      .axil_req_i    (host_req),
      .axil_rsp_o    (host_rsp),
      .epoch_status_i(epoch_status),
      .locked_o      (locked),
      .irq_o         (irq)
  );

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // one dump, taken before the task returns
  task automatic send(int channel, int generation, longint index, int prompt_i, int noise);
    dump = '0;
    dump.channel = channel_t'(channel);
    dump.generation = channel_gen_t'(generation);
    dump.index = sample_index_t'(index);
    dump.flags.valid = 1'b1;
    dump.acc[TapPrompt].i = prompt_i;
    dump.acc[TapPrompt].q = 10;
    dump.acc[TapNoise].i = noise;
    dump.acc[TapNoise].q = -noise;
    dump_valid = 1'b1;
    while (!dump_ready) @(negedge clk);
    @(negedge clk);
    dump_valid = 1'b0;
  endtask

  function automatic logic [31:0] map_bit(int channel, int word);
    return (channel / 32 == word) ? 32'(1) << (channel % 32) : 32'h0;
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    logic [31:0] data;
    int unsigned count;
    int sync_channels[3] = '{0, 33, 71};

    tb_seed(29);
    reg_base = track_base();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // EVERY REGISTER OF THE HEADER
    // RECORD_BITS and CHAN_CFG refuse values out of their range, so they are walked here.
    count = reg_count();
    if (count != 10 + 8 * 3 + 3 * Channels) $fatal(1, "header lists %0d registers", count);
    walk_w1c_ones = 1'b1;
    for (int i = 0; i < count; i++) begin
      string name;
      int unsigned offset;
      logic [31:0] mask;
      logic [31:0] pattern;
      name   = reg_name(i);
      offset = reg_offset(i);
      mask   = reg_mask(i);
      if (name == "RECORD_BITS") begin
        // only 1 to 64 bits per record are legal
        rd_check(offset, reg_reset(i));
        wr(offset, mask, RespSlverr);
        wr(offset, 32'(track_limit(0)) - 1, RespSlverr);
        wr(offset, 32'(track_limit(1)) + 1, RespSlverr);
        rd_check(offset, reg_reset(i));
        for (int k = 0; k < 8; k++) begin
          pattern = 32'($urandom_range(track_limit(0), track_limit(1)));
          wr(offset, pattern | (~mask & $urandom));
          rd_check(offset, pattern);
        end
        wr(offset, reg_reset(i));
        rd_check(offset, reg_reset(i));
      end else if (name.substr(0, 7) == "CHAN_CFG") begin
        // bit periods up to 20 and windows up to 12 are legal
        rd_check(offset, reg_reset(i));
        wr(offset, mask, RespSlverr);
        wr(offset, 32'(track_limit(2)) + 1, RespSlverr);
        wr(offset, (32'(track_limit(3)) + 1) << 8, RespSlverr);
        rd_check(offset, reg_reset(i));
        pattern = 32'($urandom_range(0, track_limit(3))) << 8 |
            32'($urandom_range(0, track_limit(2)));
        wr(offset, pattern | (~mask & $urandom));
        rd_check(offset, pattern);
        pattern = 32'(track_limit(3)) << 8 | 32'(track_limit(2));
        wr(offset, pattern);
        rd_check(offset, pattern);
        wr(offset, reg_reset(i));
        rd_check(offset, reg_reset(i));
      end else begin
        reg_walk(i);
      end
    end

    // ADDRESS SCAN
    reg_scan(32'h800, 32'h1f4, 32'h1_0000);
    // only the offset within the window is decoded
    reg_base = 32'hABCD_0000;
    rd_check(reg_at("ID"), reg_reset(find(reg_at("ID"))));
    reg_base = track_base();
    // misaligned and partial accesses
    rd(reg_at("SYNC_CTRL") + 1, data, RespSlverr);
    wr(reg_at("SYNC_CTRL") + 2, 32'h1234_5678, RespSlverr);
    u_host.write(reg_base + reg_at("SYNC_CTRL"), 32'h0000_0101, RespSlverr, 4'b0011);
    rd_check(reg_at("SYNC_CTRL"), reg_reset(find(reg_at("SYNC_CTRL"))));
    checks++;

    // EPOCH GATHERER STATUS
    epoch_status.completed = 32'd1234;
    epoch_status.dropped = 32'd7;
    epoch_status.band_absent = 2'b10;
    rd_check(reg_at("EPOCH_COMPLETED"), 32'd1234);
    rd_check(reg_at("EPOCH_DROPPED"), 32'd7);
    rd_check(reg_at("EPOCH_BANDS"), 32'h2);
    @(negedge clk);
    epoch_status.drop = 1'b1;
    @(negedge clk);
    epoch_status.drop = 1'b0;
    rd_check(reg_at("INT_STATUS"), track_int_bit(0));
    rd_check(reg_at("INT_PENDING"), 32'h0);
    if (irq) $fatal(1, "interrupt without enable");
    wr(reg_at("INT_ENABLE"), track_int_bit(0));
    if (!irq) $fatal(1, "epoch drop interrupt not raised");
    rd_check(reg_at("INT_PENDING"), track_int_bit(0));
    // a drop in the cycle of the clear wins
    fork
      wr(reg_at("INT_STATUS"), 32'h1);
      begin
        while (!(u_dut.u_regs.do_write && u_dut.u_regs.reg_addr == 16'(reg_at(
            "INT_STATUS"
        ))))
        @(negedge clk);
        epoch_status.drop = 1'b1;
        @(negedge clk);
        epoch_status.drop = 1'b0;
      end
    join
    rd_check(reg_at("INT_STATUS"), track_int_bit(0));
    wr(reg_at("INT_STATUS"), 32'h1);
    rd_check(reg_at("INT_STATUS"), 32'h0);
    if (irq) $fatal(1, "interrupt stays after its clear");
    wr(reg_at("INT_ENABLE"), 32'h0);
    checks++;

    // CHANNEL EVENTS
    // Bit period 2, window 0 and sync at the first sign change: a restart, a sign change that
    // declares sync at phase 1, a strong prompt that locks, a sign change inside a bit (slip) and
    // a dump without signal (loss).
    wr(reg_at("SYNC_CTRL"), 32'h0001_0101);
    foreach (sync_channels[k]) begin
      int c;
      c = sync_channels[k];
      wr(reg_at($sformatf("CHAN_CFG(%0d)", c)), 32'h0000_0002);
      send(c, 5, 1_000_000, 40000, 30);
      send(c, 5, 1_048_000, -40000, 30);
      send(c, 5, 1_096_000, -40000, 30);
      send(c, 5, 1_144_000, 40000, 30);
      send(c, 5, 1_192_000, -40000, 30);
      send(c, 5, 1_240_000, 0, 3000);
    end
    tick(40);
    for (int w = 0; w < 3; w++) begin
      logic [31:0] expected;
      expected = map_bit(sync_channels[0], w) | map_bit(sync_channels[1], w) |
          map_bit(sync_channels[2], w);
      rd_check(reg_at($sformatf("SYNC_STATUS(%0d)", w)), expected);
      rd_check(reg_at($sformatf("SYNCED(%0d)", w)), expected);
      rd_check(reg_at($sformatf("SLIP_STATUS(%0d)", w)), expected);
      rd_check(reg_at($sformatf("LOSS_STATUS(%0d)", w)), expected);
      rd_check(reg_at($sformatf("LOCKED(%0d)", w)), 32'h0);
    end
    rd_check(reg_at("CHAN_STATUS(33)"), {8'b0, 8'd5, 8'd5, 5'd1, 3'b110});
    if (irq || locked != '0) $fatal(1, "interrupt or lock without cause");
    for (int group = 0; group < 3; group++) begin
      string status;
      string enable;
      status = (group == 0) ? "LOSS_STATUS" : ((group == 1) ? "SYNC_STATUS" : "SLIP_STATUS");
      enable = (group == 0) ? "LOSS_ENABLE" : ((group == 1) ? "SYNC_ENABLE" : "SLIP_ENABLE");
      wr(reg_at($sformatf("%s(1)", enable)), map_bit(33, 1));
      if (!irq) $fatal(1, "%s: no interrupt", status);
      rd_check(reg_at("INT_PENDING"), track_int_bit(group + 1));
      wr(reg_at($sformatf("%s(1)", status)), map_bit(33, 1));
      if (irq) $fatal(1, "%s: interrupt stays after its clear", status);
      rd_check(reg_at($sformatf("%s(0)", status)), map_bit(0, 0));
      rd_check(reg_at($sformatf("%s(2)", status)), map_bit(71, 2));
      wr(reg_at($sformatf("%s(2)", enable)), map_bit(71, 2));
      if (!irq) $fatal(1, "%s: no interrupt for channel 71", status);
      wr(reg_at($sformatf("%s(2)", status)), 32'hffff_ffff);
      wr(reg_at($sformatf("%s(0)", status)), 32'hffff_ffff);
      if (irq) $fatal(1, "%s: interrupt stays", status);
      wr(reg_at($sformatf("%s(1)", enable)), 32'h0);
      wr(reg_at($sformatf("%s(2)", enable)), 32'h0);
      checks++;
    end

    if (checks < 2000) $fatal(1, "too few checks: %0d", checks);
    $display("lock_regs: %0d registers in the header, %0d checks, %0d cycles", count, checks,
             cycle);
    $display("PASS");
    $finish;
  end

endmodule
