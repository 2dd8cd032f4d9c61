// Every register of the tracking header against the lock unit's register block, with SLVERR cases and interrupts.
`timescale 1ns / 1ps

module tb_lock_regs;
  import nen_pkg::*;

  import "DPI-C" function int track_reg_count();
  import "DPI-C" function string track_reg_name(int i);
  import "DPI-C" function int unsigned track_reg_offset(int i);
  import "DPI-C" function int unsigned track_reg_access(int i);
  import "DPI-C" function int unsigned track_reg_reset(int i);
  import "DPI-C" function int unsigned track_reg_mask(int i);
  import "DPI-C" function int unsigned track_base();
  import "DPI-C" function int unsigned track_limit(int which);
  import "DPI-C" function int unsigned track_int_bit(int which);

  localparam int unsigned Channels = nen_channels(NEN_CFG_DEFAULT);
  localparam longint unsigned WatchdogCycles = 600_000;
  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessRo = 1;
  localparam int unsigned AccessRov = 2;
  localparam int unsigned AccessW1c = 3;
  localparam int unsigned AccessWo = 4;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // DUT AND HOST
  // ==========================================================================
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  logic dump_valid = 1'b0;
  logic dump_ready;
  dump_t dump = '0;
  logic rec_valid;
  record_t rec;
  epoch_status_t epoch_status = '0;
  logic [Channels-1:0] locked;
  logic irq;

  nen_axil_host #(
      .SEED(17)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  nen_lock #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .dump_valid_i  (dump_valid),
      .dump_ready_o  (dump_ready),
      .dump_i        (dump),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (1'b1),
      .rec_o         (rec),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .epoch_status_i(epoch_status),
      .locked_o      (locked),
      .irq_o         (irq)
  );

  longint unsigned checks = 0;
  longint unsigned cycles = 0;
  logic [31:0] base;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wr(int unsigned offset, logic [31:0] data, axi_resp_e resp = RespOkay);
    u_host.write(base + offset, data, resp);
    checks++;
  endtask

  task automatic rd_check(int unsigned offset, logic [31:0] data, logic [31:0] mask = '1);
    u_host.read_check(base + offset, data, mask);
    checks++;
  endtask

  task automatic rd(int unsigned offset, output logic [31:0] data,
                    input axi_resp_e resp = RespOkay);
    u_host.read(base + offset, data, resp);
    checks++;
  endtask

  function automatic int find(int unsigned offset);
    for (int i = 0; i < track_reg_count(); i++) begin
      if (track_reg_offset(i) == offset) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned reg_at(string name);
    for (int i = 0; i < track_reg_count(); i++) begin
      if (track_reg_name(i) == name) return track_reg_offset(i);
    end
    $fatal(1, "no register %s in the header", name);
    return 0;
  endfunction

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
    int unsigned offset;
    int unsigned access;
    int sync_channels[3] = '{0, 33, 71};

    $urandom(29);
    base = track_base();
    tick(3);
    rst_ni = 1'b1;
    tick(2);

    // EVERY REGISTER OF THE HEADER
    count = track_reg_count();
    if (count != 10 + 8 * 3 + 3 * Channels) $fatal(1, "header lists %0d registers", count);
    for (int i = 0; i < count; i++) begin
      string name;
      name   = track_reg_name(i);
      offset = track_reg_offset(i);
      access = track_reg_access(i);
      case (access)
        AccessRw: begin
          logic [31:0] mask;
          logic [31:0] pattern;
          mask = track_reg_mask(i);
          rd_check(offset, track_reg_reset(i));
          if (name == "RECORD_BITS") begin
            // only 1 to 64 bits per record are legal
            wr(offset, mask, RespSlverr);
            wr(offset, 32'(track_limit(0)) - 1, RespSlverr);
            wr(offset, 32'(track_limit(1)) + 1, RespSlverr);
            rd_check(offset, track_reg_reset(i));
            for (int k = 0; k < 8; k++) begin
              pattern = 32'($urandom_range(track_limit(0), track_limit(1)));
              wr(offset, pattern | (~mask & $urandom));
              rd_check(offset, pattern);
            end
          end else if (name.substr(0, 7) == "CHAN_CFG") begin
            // bit periods up to 20 and windows up to 12 are legal
            wr(offset, mask, RespSlverr);
            wr(offset, 32'(track_limit(2)) + 1, RespSlverr);
            wr(offset, (32'(track_limit(3)) + 1) << 8, RespSlverr);
            rd_check(offset, track_reg_reset(i));
            pattern = 32'($urandom_range(0, track_limit(3))) << 8 |
                32'($urandom_range(0, track_limit(2)));
            wr(offset, pattern | (~mask & $urandom));
            rd_check(offset, pattern);
            pattern = 32'(track_limit(3)) << 8 | 32'(track_limit(2));
            wr(offset, pattern);
            rd_check(offset, pattern);
          end else begin
            wr(offset, 32'hffff_ffff);
            rd_check(offset, mask);
            pattern = $urandom;
            wr(offset, pattern);
            rd_check(offset, pattern & mask);
          end
          wr(offset, track_reg_reset(i));
          rd_check(offset, track_reg_reset(i));
        end
        AccessRo: begin
          rd_check(offset, track_reg_reset(i));
          wr(offset, ~track_reg_reset(i), RespSlverr);
          rd_check(offset, track_reg_reset(i));
        end
        AccessRov: begin
          rd_check(offset, track_reg_reset(i));
          wr(offset, 32'h5a5a_5a5a, RespSlverr);
          rd_check(offset, track_reg_reset(i));
        end
        AccessW1c: begin
          rd_check(offset, track_reg_reset(i));
          wr(offset, 32'hffff_ffff);
          rd_check(offset, track_reg_reset(i));
        end
        AccessWo: begin
          rd(offset, data, RespSlverr);
          if (data != 0) $fatal(1, "%s: SLVERR read returned data", name);
        end
        default: $fatal(1, "%s: unknown access type %0d", name, access);
      endcase
    end

    // ADDRESS SCAN
    // Every word of the first 2 KB and a sample above answers OKAY exactly when the header lists a
    // register there.
    for (int unsigned a = 0; a < 32'h1_0000; a += (a < 32'h800) ? 4 : 32'h1f4) begin
      int i;
      bit readable;
      i = find(a);
      readable = (i >= 0) && track_reg_access(i) != AccessWo;
      rd(a, data, readable ? RespOkay : RespSlverr);
      if (i < 0) begin
        if (data != 0) $fatal(1, "SLVERR read at %h returned data", a);
        wr(a, 32'hffff_ffff, RespSlverr);
      end
    end
    // only the offset within the window is decoded
    base = 32'hABCD_0000;
    rd_check(reg_at("ID"), track_reg_reset(find(reg_at("ID"))));
    base = track_base();
    // misaligned and partial accesses
    rd(reg_at("SYNC_CTRL") + 1, data, RespSlverr);
    wr(reg_at("SYNC_CTRL") + 2, 32'h1234_5678, RespSlverr);
    u_host.write(base + reg_at("SYNC_CTRL"), 32'h0000_0101, RespSlverr, 4'b0011);
    rd_check(reg_at("SYNC_CTRL"), track_reg_reset(find(reg_at("SYNC_CTRL"))));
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
             cycles);
    $display("PASS");
    $finish;
  end

endmodule
