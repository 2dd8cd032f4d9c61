// Every register of the acquisition header against nen_acq, with job legality, a full queue, band and core resets.
`timescale 1ns / 1ps

module tb_acq_regs;
  import nen_pkg::*;

  localparam int unsigned Bands = 2;
  localparam int unsigned TbHalfPeriod = 1;
  localparam longint unsigned TbWatchdogCycles = 400_000;
  localparam int unsigned TbHostSeed = 21;

  `define NEN_TB_HOST
  `include "dv/common/nen_tb_base.svh"

  // header table through DPI
  `include "dv/common/nen_reg_walk.svh"
  `NEN_REG_TABLE(acq_reg)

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

  localparam int unsigned StatusBandReset = 2;
  localparam int unsigned StatusNoSnapshot = 3;

  // ==========================================================================
  // DUT
  // ==========================================================================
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

  nen_acq #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axil_req_i       (host_req),
      .axil_rsp_o       (host_rsp),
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

  // RECORD MONITOR
  record_t records[$];

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) records.push_back(rec);
  end

  // With no published block the ring must never be read.
  always @(posedge clk) begin
    if (rst_n) begin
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

  // largest code step whose replica of lags points stays within one period of length chips
  function automatic logic [31:0] span_limit(int unsigned lags, int unsigned length);
    return 32'(((longint'(length) << 32) - 1) / longint'(lags - 1));
  endfunction

  task automatic refused_with(string name, logic [31:0] value, string what);
    wr(reg_at(name), value);
    refused(what);
  endtask

  // job 9 with one field of JOB_CTRL out of range
  task automatic refused_ctrl(int unsigned capture, int unsigned log2_points, int unsigned coherent,
                              int unsigned noncoherent, string what);
    refused_with("JOB_CTRL", acq_job_ctrl(9, 0, capture, 0, log2_points, coherent, noncoherent, 3),
                 what);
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
    int unsigned jobs;
    longint unsigned far_block;

    tb_seed(5);
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // EVERY REGISTER OF THE HEADER
    count = reg_count();
    check(count == 21, $sformatf("header lists %0d registers", count));
    walk_volatile_inverted = 1'b1;
    reg_walk_all();

    // ADDRESS SCAN
    reg_scan(32'h100, 32'h3f4, 32'h1_0000);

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
    refused_ctrl(3, 10, 2, 2, "capture 3");
    refused_ctrl(0, 9, 2, 2, "log2 9");
    refused_ctrl(0, 14, 1, 1, "log2 14");
    refused_ctrl(0, 10, 0, 2, "coherent 0");
    refused_ctrl(0, 10, 33, 1, "coherent 33");
    refused_ctrl(0, 10, 2, 0, "noncoherent 0");
    refused_ctrl(0, 10, 1, 33, "noncoherent 33");
    refused_ctrl(0, 13, 2, 3, "Ncoh Nnc N of 49,152");
    refused_ctrl(0, 10, 32, 2, "Ncoh Nnc N of 65,536");
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 10, 2, 2, 3));
    refused_with("RESAMPLE_STEP", 32'h0000_ffff, "resample step below 2^16");
    wr(reg_at("RESAMPLE_STEP"), 32'h8000_0000);
    refused_with("CODE_STEP", 0, "code step 0");
    wr(reg_at("CODE_STEP"), 32'h8000_0000);
    refused_with("SEARCH", acq_search(0, 1), "no bins");
    refused_with("SEARCH", acq_search(65, 1), "65 bins");
    wr(reg_at("SEARCH"), acq_search(8, 1));
    refused_with("CODE_LENGTH", acq_code_length(0, 0, 0), "length 0");
    wr(reg_at("CODE_LENGTH"), acq_code_length(1023, 0, 0));
    refused_with("START_CHIP", 1023, "start chip at the length");
    wr(reg_at("START_CHIP"), 1022);
    // the largest legal products, and a replica one step past a period
    wr(reg_at("JOB_CTRL"), acq_job_ctrl(9, 0, 0, 0, 13, 4, 1, 3));
    wr(reg_at("RESAMPLE_STEP"), 32'h0001_0000);
    wr(reg_at("SEARCH"), acq_search(64, 1));
    refused_with("CODE_STEP", span_limit(8192, 1023) + 1, "replica past one period");
    wr(reg_at("CODE_STEP"), span_limit(8192, 1023));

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
    rst_n = 1'b0;
    tick(3);
    check(
        host_rsp.aw_ready == 0 && host_rsp.ar_ready == 0 && host_rsp.b_valid == 0 && host_rsp.r_valid == 0,
        "bus handshake in reset");
    rst_n = 1'b1;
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
    $display("acq_regs: %0d registers in the header, %0d checks, %0d cycles", count, checks, cycle);
    $display("PASS");
    $finish;
  end

endmodule
