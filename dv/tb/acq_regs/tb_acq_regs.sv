// Every register of the acquisition header against nen_acq, with job legality, a full queue, band and core resets.
`timescale 1ns / 1ps

module tb_acq_regs;
  import nen_pkg::*;

  localparam int unsigned Bands = 2;
  localparam longint unsigned WatchdogCycles = 400_000;

  // header table through DPI
  import "DPI-C" function int acq_reg_count();
  import "DPI-C" function string acq_reg_name(int i);
  import "DPI-C" function int unsigned acq_reg_offset(int i);
  import "DPI-C" function int unsigned acq_reg_access(int i);
  import "DPI-C" function int unsigned acq_reg_reset(int i);
  import "DPI-C" function int unsigned acq_reg_mask(int i);
  import "DPI-C" function int unsigned acq_base();
  import "DPI-C" function int unsigned acq_queue_depth();
  import "DPI-C" function int unsigned acq_job_ctrl(
    int unsigned tag,
    int unsigned band,
    int unsigned capture,
    int unsigned half,
    int unsigned log2_points,
    int unsigned coherent,
    int unsigned noncoherent,
    int unsigned shift
  );
  import "DPI-C" function int unsigned acq_search(
    int unsigned bin_count,
    int unsigned threshold
  );
  import "DPI-C" function int unsigned acq_code_length(
    int unsigned chips,
    int unsigned base,
    int unsigned memory
  );
  import "DPI-C" function int unsigned acq_status_queued(int unsigned v);
  import "DPI-C" function int unsigned acq_status_running(int unsigned v);
  import "DPI-C" function int unsigned acq_status_phase(int unsigned v);
  import "DPI-C" function int unsigned acq_status_tag(int unsigned v);
  import "DPI-C" function int unsigned acq_result_tag(int unsigned v);
  import "DPI-C" function int unsigned acq_result_status(int unsigned v);

  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessRo = 1;
  localparam int unsigned AccessRov = 2;
  localparam int unsigned AccessW1c = 3;
  localparam int unsigned AccessWo = 4;

  localparam int unsigned StatusBandReset = 2;
  localparam int unsigned StatusNoSnapshot = 3;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // DUT AND HOST
  // ==========================================================================
  axil_req_t host_req;
  axil_rsp_t axil_rsp;
  logic irq;
  ring_rd_req_t [Bands-1:0] ring_req;
  ring_rd_rsp_t [Bands-1:0] ring_rsp = '0;
  logic [Bands-1:0] hold_valid;
  block_num_t [Bands-1:0] hold_block;
  logic [Bands-1:0] published_valid = '0;
  block_num_t [Bands-1:0] published_block = '0;
  logic [Bands-1:0] band_reset = '0;
  logic code_req_valid;
  code_ram_req_t code_req;
  code_ram_rsp_t code_rsp = '0;
  logic rec_valid;
  logic rec_ready = 1'b1;
  record_t rec;

  nen_axil_host #(
      .SEED(21)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .req_o (host_req),
      .rsp_i (axil_rsp)
  );

  nen_acq #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .axil_req_i       (host_req),
      .axil_rsp_o       (axil_rsp),
      .irq_o            (irq),
      .ring_req_o       (ring_req),
      .ring_rsp_i       (ring_rsp),
      .hold_valid_o     (hold_valid),
      .hold_block_o     (hold_block),
      .published_valid_i(published_valid),
      .published_block_i(published_block),
      .band_reset_i     (band_reset),
      .code_req_valid_o (code_req_valid),
      .code_req_ready_i (1'b1),
      .code_req_o       (code_req),
      .code_rsp_i       (code_rsp),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_o            (rec)
  );

  longint unsigned checks = 0;
  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // RECORD MONITOR
  record_t records[$];

  always @(posedge clk) begin
    if (rst_ni && rec_valid && rec_ready) records.push_back(rec);
  end

  // With no published block the ring must never be read.
  always @(posedge clk) begin
    if (rst_ni) begin
      for (int b = 0; b < Bands; b++) begin
        if (ring_req[b].pop) $fatal(1, "ring %0d popped with no word", b);
      end
      if (code_req_valid) $fatal(1, "code RAM read with no search");
    end
  end

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wr(int unsigned addr, logic [31:0] data, axi_resp_e resp = RespOkay);
    u_host.write(addr, data, resp);
    checks++;
  endtask

  task automatic rd_check(int unsigned addr, logic [31:0] data, logic [31:0] mask = '1);
    u_host.read_check(addr, data, mask);
    checks++;
  endtask

  task automatic rd(int unsigned addr, output logic [31:0] data, input axi_resp_e resp = RespOkay);
    u_host.read(addr, data, resp);
    checks++;
  endtask

  function automatic int find(int unsigned offset);
    for (int i = 0; i < acq_reg_count(); i++) begin
      if (acq_reg_offset(i) == offset) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned reg_at(string name);
    for (int i = 0; i < acq_reg_count(); i++) begin
      if (acq_reg_name(i) == name) return acq_reg_offset(i);
    end
    $fatal(1, "no register %s in the header", name);
    return 0;
  endfunction

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) $fatal(1, "%s", what);
  endtask

  // a legal job: one C/A code, 1,024 points, 2 x 2 sums, 8 bins
  task automatic stage_job(int unsigned tag, int unsigned band, int unsigned capture,
                           longint unsigned block);
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(tag, band, capture, 0, 10, 2, 2, 3));
    wr(reg_at("JOB_BLOCK_LO"), block[31:0]);
    wr(reg_at("JOB_BLOCK_HI"), block[63:32]);
    wr(reg_at("RESAMPLE_STEP"), 32'h8000_0000);
    wr(reg_at("CODE_STEP"), 32'h8000_0000);
    wr(reg_at("SEARCH"), acq_search(8, 16'h0300));
    wr(reg_at("START_CHIP"), 0);
    wr(reg_at("CODE_LENGTH"), acq_code_length(1023, 0, 0));
  endtask

  task automatic status(output int unsigned queued, output int unsigned running,
                        output int unsigned phase, output int unsigned tag);
    logic [31:0] data;
    rd(reg_at("STATUS"), data);
    queued = acq_status_queued(data);
    running = acq_status_running(data);
    phase = acq_status_phase(data);
    tag = acq_status_tag(data);
  endtask

  task automatic expect_status(int unsigned queued, int unsigned running, int unsigned phase,
                               int unsigned tag);
    int unsigned q, r, p, t;
    status(q, r, p, t);
    check(q == queued && r == running && p == phase && t == (running ? tag : 0), $sformatf(
          "STATUS queued %0d running %0d phase %0d tag %0d, expected %0d %0d %0d %0d",
          q,
          r,
          p,
          t,
          queued,
          running,
          phase,
          tag
          ));
  endtask

  // a push that must be refused leaves the queue as it was
  task automatic refused(string what);
    int unsigned q, r, p, t;
    wr(reg_at("PUSH"), 0, RespSlverr);
    status(q, r, p, t);
    check(q == 0 && r == 0, $sformatf("refused push (%s) changed the queue", what));
  endtask

  task automatic wait_records(int unsigned count);
    int unsigned guard = 0;
    while (records.size() < count) begin
      tick();
      guard++;
      if (guard > 20000) $fatal(1, "only %0d of %0d records", records.size(), count);
    end
  endtask

  function automatic void check_result(record_t record, int unsigned tag, int unsigned result,
                                       longint unsigned index);
    checks++;
    if (record[0][7:0] != RecAcq || record[0][15:8] != tag[7:0] || record[0][50:48] != result[2:0] ||
        record[0][127:64] != index || record[0][32] || record[1] != '0 || record[2][63:0] != '0) begin
      $fatal(1, "result record %h, expected tag %0d status %0d index %h", record, tag, result,
             index);
    end
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    logic [31:0] data;
    int unsigned count;
    int unsigned offset;
    int unsigned access;
    int unsigned jobs;
    longint unsigned far_block;

    $urandom(5);
    tick(3);
    rst_ni = 1'b1;
    tick(2);

    // EVERY REGISTER OF THE HEADER
    count = acq_reg_count();
    check(count == 21, $sformatf("header lists %0d registers", count));
    for (int i = 0; i < count; i++) begin
      offset = acq_reg_offset(i);
      access = acq_reg_access(i);
      case (access)
        AccessRw: begin
          logic [31:0] mask;
          logic [31:0] pattern;
          mask = acq_reg_mask(i);
          rd_check(offset, acq_reg_reset(i));
          wr(offset, 32'hffff_ffff);
          rd_check(offset, mask);
          pattern = $urandom;
          wr(offset, pattern);
          rd_check(offset, pattern & mask);
          wr(offset, acq_reg_reset(i));
          rd_check(offset, acq_reg_reset(i));
        end
        AccessRo, AccessRov: begin
          rd_check(offset, acq_reg_reset(i));
          wr(offset, ~acq_reg_reset(i), RespSlverr);
          rd_check(offset, acq_reg_reset(i));
        end
        AccessW1c: begin
          rd_check(offset, acq_reg_reset(i));
          wr(offset, acq_reg_mask(i));
          rd_check(offset, acq_reg_reset(i));
        end
        AccessWo: begin
          rd(offset, data, RespSlverr);
          check(data == 0, $sformatf("%s: SLVERR read returned data", acq_reg_name(i)));
        end
        default: $fatal(1, "%s: unknown access type %0d", acq_reg_name(i), access);
      endcase
    end

    // ADDRESS SCAN
    // Every word of the first 256 bytes and a sample above answers OKAY exactly when the header lists a
    // readable register there.
    for (int unsigned a = 0; a < 32'h1_0000; a += (a < 32'h100) ? 4 : 32'h3f4) begin
      int i;
      bit readable;
      i = find(a);
      readable = (i >= 0) && acq_reg_access(i) != AccessWo;
      rd(a, data, readable ? RespOkay : RespSlverr);
      if (i < 0) wr(a, 32'hffff_ffff, RespSlverr);
    end

    // the block decodes the low 16 bits, so its window base reaches the same registers
    wr(acq_base() + reg_at("MIX_STEP"), 32'h1357_9bdf);
    rd_check(reg_at("MIX_STEP"), 32'h1357_9bdf);
    rd_check(acq_base() + reg_at("MIX_STEP"), 32'h1357_9bdf);
    wr(reg_at("MIX_STEP"), 0);

    // misaligned and partial accesses
    rd(reg_at("MIX_STEP") + 1, data, RespSlverr);
    wr(reg_at("MIX_STEP") + 2, 32'h1234_5678, RespSlverr);
    u_host.write(reg_at("MIX_STEP"), 32'h1234_5678, RespSlverr, 4'b0011);
    rd_check(reg_at("MIX_STEP"), 32'h0);

    // ILLEGAL JOBS
    // Each push below breaks one rule of a legal job and must change nothing.
    stage_job(9, 0, 0, 64'd1000);
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 3, 0, 10, 2, 2, 3));
    refused("capture 3");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 9, 2, 2, 3));
    refused("log2 9");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 14, 1, 1, 3));
    refused("log2 14");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 0, 2, 3));
    refused("coherent 0");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 33, 1, 3));
    refused("coherent 33");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 2, 0, 3));
    refused("noncoherent 0");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 1, 33, 3));
    refused("noncoherent 33");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 13, 2, 3, 3));
    refused("Ncoh Nnc N of 49,152");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 32, 2, 3));
    refused("Ncoh Nnc N of 65,536");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 2, 2, 3));
    wr(reg_at("RESAMPLE_STEP"), 32'h0000_ffff);
    refused("resample step below 2^16");
    wr(reg_at("RESAMPLE_STEP"), 32'h8000_0000);
    wr(reg_at("CODE_STEP"), 0);
    refused("code step 0");
    wr(reg_at("CODE_STEP"), 32'h8000_0000);
    wr(reg_at("SEARCH"), acq_search(0, 1));
    refused("no bins");
    wr(reg_at("SEARCH"), acq_search(65, 1));
    refused("65 bins");
    wr(reg_at("SEARCH"), acq_search(8, 1));
    wr(reg_at("CODE_LENGTH"), acq_code_length(0, 0, 0));
    refused("length 0");
    wr(reg_at("CODE_LENGTH"), acq_code_length(1023, 0, 0));
    wr(reg_at("START_CHIP"), 1023);
    refused("start chip at the length");
    wr(reg_at("START_CHIP"), 1022);
    // the largest legal products
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 13, 4, 1, 3));
    wr(reg_at("RESAMPLE_STEP"), 32'h0001_0000);
    wr(reg_at("CODE_STEP"), 32'hffff_ffff);
    wr(reg_at("SEARCH"), acq_search(64, 1));

    // FULL QUEUE
    // Jobs on a block that is never published wait, so the first runs and the next four fill the queue.
    far_block = 64'h0012_3456_789a;
    expect_status(0, 0, 0, 0);
    wr(reg_at("PUSH"), 0);
    tick(4);
    expect_status(0, 1, 1, 9);
    for (int unsigned j = 1; j <= acq_queue_depth(); j++) begin
      stage_job(9 + j, 0, 0, far_block + j);
      wr(reg_at("PUSH"), 32'hdead_beef);
      expect_status(j, 1, 1, 9);
    end
    stage_job(20, 0, 0, far_block);
    wr(reg_at("PUSH"), 0, RespSlverr);
    expect_status(acq_queue_depth(), 1, 1, 9);
    // staging is left unchanged by the pushes
    rd_check(reg_at("JOB_CTRL"), acq_job_ctrl(20, 0, 0, 0, 10, 2, 2, 3));
    check(hold_valid == '0, "hold raised while waiting");
    check(records.size() == 0, "record before any job ended");

    // BAND RESETS
    // The other band's reset leaves the jobs alone, their own band's reset ends all five.
    @(negedge clk);
    band_reset[1] = 1'b1;
    @(negedge clk);
    band_reset[1] = 1'b0;
    tick(10);
    expect_status(acq_queue_depth(), 1, 1, 9);
    check(records.size() == 0, "band 1 reset ended a band 0 job");
    rd_check(reg_at("IRQ_STATUS"), 0);
    check(!irq, "interrupt with no job ended");

    @(negedge clk);
    band_reset[0] = 1'b1;
    @(negedge clk);
    band_reset[0] = 1'b0;
    jobs = acq_queue_depth() + 1;
    wait_records(jobs);
    tick(20);
    check(records.size() == jobs, $sformatf("%0d records for %0d jobs", records.size(), jobs));
    check_result(records[0], 9, StatusBandReset, 64'(64'd1000 * 512));
    for (int unsigned j = 1; j <= acq_queue_depth(); j++) begin
      check_result(records[j], 9 + j, StatusBandReset, 64'((far_block + j) * 512));
    end
    expect_status(0, 0, 0, 0);
    rd_check(reg_at("JOBS_DONE"), jobs);
    rd(reg_at("LAST_RESULT"), data);
    check(acq_result_tag(data) == 13 && acq_result_status(data) == StatusBandReset, $sformatf(
          "LAST_RESULT %h", data));

    // INTERRUPTS
    rd_check(reg_at("IRQ_STATUS"), 3);
    check(!irq, "interrupt while disabled");
    wr(reg_at("IRQ_ENABLE"), 1);
    tick();
    check(irq, "done interrupt not raised");
    wr(reg_at("IRQ_STATUS"), 1);
    rd_check(reg_at("IRQ_STATUS"), 2);
    tick();
    check(!irq, "done interrupt not cleared");
    wr(reg_at("IRQ_ENABLE"), 2);
    tick();
    check(irq, "error interrupt not raised");
    wr(reg_at("IRQ_STATUS"), 2);
    rd_check(reg_at("IRQ_STATUS"), 0);
    tick();
    check(!irq, "error interrupt not cleared");

    // NO SNAPSHOT
    // A reuse job before any capture ends at once with its own result.
    records.delete();
    stage_job(30, 1, 2, 0);
    wr(reg_at("PUSH"), 0);
    wait_records(1);
    check_result(records[0], 30, StatusNoSnapshot, 0);
    rd_check(reg_at("IRQ_STATUS"), 3);
    check(irq, "error interrupt after no snapshot");

    // CORE RESET IN MID-JOB
    // A capture of the next block waits on band 1, the reset drops it, and a read in the first cycle after
    // the reset answers from reset values.
    records.delete();
    stage_job(31, 1, 1, 0);
    wr(reg_at("PUSH"), 0);
    stage_job(32, 1, 1, 0);
    wr(reg_at("PUSH"), 0);
    expect_status(1, 1, 1, 31);
    @(negedge clk);
    rst_ni = 1'b0;
    tick(3);
    check(
        axil_rsp.aw_ready == 0 && axil_rsp.ar_ready == 0 && axil_rsp.b_valid == 0 && axil_rsp.r_valid == 0,
        "bus handshake in reset");
    rst_ni = 1'b1;
    u_host.delay_max = 0;
    rd_check(reg_at("STATUS"), 0);
    u_host.delay_max = 3;
    rd_check(reg_at("JOB_CTRL"), 0);
    rd_check(reg_at("JOBS_DONE"), 0);
    rd_check(reg_at("IRQ_ENABLE"), 0);
    check(!irq && hold_valid == '0, "interrupt or hold after reset");
    tick(50);
    check(records.size() == 0, "record from a job dropped by the reset");

    if (checks < 400) $fatal(1, "too few checks: %0d", checks);
    $display("acq_regs: %0d registers in the header, %0d checks, %0d cycles", count, checks,
             cycles);
    $display("PASS");
    $finish;
  end

endmodule
