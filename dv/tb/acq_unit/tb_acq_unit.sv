module tb_acq_unit #(
    parameter bit Small = 1'b0  // the unit at NEN_CFG_SMALL
);

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_acq_dpi::*;
  import nen_gen_dpi::*;

  localparam nen_cfg_t CFG = Small ? NEN_CFG_SMALL : NEN_CFG_DEFAULT;
  localparam int unsigned Bands = CFG.bands;
  localparam logic [31:0] Base = 32'h0002_0000;
  localparam longint TargetCycles = 2_000_000;
  localparam int KeepBlocks = 48;  // ring samples kept behind the writer for late reads

  // REGISTER OFFSETS
  localparam logic [15:0] RegJobCtrl = 16'h000;
  localparam logic [15:0] RegJobBlockLo = 16'h004;
  localparam logic [15:0] RegJobBlockHi = 16'h008;
  localparam logic [15:0] RegMixStep = 16'h00C;
  localparam logic [15:0] RegResampleStep = 16'h010;
  localparam logic [15:0] RegCodeStep = 16'h014;
  localparam logic [15:0] RegDopplerStart = 16'h018;
  localparam logic [15:0] RegDopplerStep = 16'h01C;
  localparam logic [15:0] RegSearch = 16'h020;
  localparam logic [15:0] RegStartChip = 16'h024;
  localparam logic [15:0] RegCodeG1Taps = 16'h028;
  localparam logic [15:0] RegCodeG1Init = 16'h02C;
  localparam logic [15:0] RegCodeG2Taps = 16'h030;
  localparam logic [15:0] RegCodeG2Init = 16'h034;
  localparam logic [15:0] RegCodeLength = 16'h038;
  localparam logic [15:0] RegPush = 16'h040;
  localparam logic [15:0] RegStatus = 16'h044;
  localparam logic [15:0] RegJobsDone = 16'h048;
  localparam logic [15:0] RegIrqStatus = 16'h04C;
  localparam logic [15:0] RegIrqEnable = 16'h050;
  localparam logic [15:0] RegLastResult = 16'h054;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  localparam realtime TbHalfPeriod = 1302.083ps;
  localparam longint TbWatchdogCycles = 40_000_000;
  localparam int unsigned HostSeed = 7;
  localparam int unsigned RingSeed = 11;
  localparam int unsigned CodeSeed = 13;

  `include "dv/common/nen_tb_base.svh"
  `include "dv/common/nen_acq_bench.svh"
  `include "dv/common/nen_acq_models.svh"

  // ==========================================================================
  // CHECKS
  // ==========================================================================

  localparam int unsigned TbRandomSeed = 32'h2545_f491;

  `include "dv/common/nen_tb_check.svh"

  // first cycle after a reset with a register request up
  longint released_at = -1;
  longint first_request_at = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_at <= -1;
      first_request_at <= -1;
    end else begin
      if (released_at < 0) released_at <= cycle;
      if (first_request_at < 0 && (axil_req.ar_valid || axil_req.aw_valid)) first_request_at <= cycle;
    end
  end

  // ==========================================================================
  // RING WRITERS
  // ==========================================================================

  typedef enum int {
    SourceGenerator,
    SourcePattern,
    SourceZero
  } source_e;

  source_e     source[Bands];
  chandle      generator[Bands];
  longint      pattern_base[Bands];   // sample index of point 0 of the pattern
  int          pattern_points[Bands];  // pattern repeats every this many points, two samples per point
  logic [7:0]  pattern_value[8192];

  longint      next_block[Bands];
  longint      first_block[Bands];     // first block since the last flush
  int          band_gen[Bands];
  bit          publishing[Bands];
  int          publish_period[Bands];
  int          publish_wait[Bands];
  longint      publish_limit[Bands];
  int unsigned marked_overruns[Bands];
  longint      last_published[Bands];
  bit          flush_request[Bands];
  int          gap_every[Bands];       // blocks with the gap flag, 0 for none
  int          blank_every[Bands];     // blocks with the blanked flag

  function automatic logic [7:0] source_sample(int b, longint index);
    case (source[b])
      SourceGenerator: return nen_gen_dpi_next(generator[b]);
      SourcePattern: begin
        longint offset = index - pattern_base[b];
        if (offset < 0) return 8'h00;
        return pattern_value[13'((offset/2)%longint'(pattern_points[b]))];
      end
      default: return 8'h00;
    endcase
  endfunction

  function automatic void ring_write(int b, longint index, logic [7:0] value);
    if (b == 0) g_ring[0].u_ring.write_sample(index, value);
    else g_ring[1].u_ring.write_sample(index, value);
    nen_acq_dpi_ring_write(b, index, int'(value));
  endfunction

  function automatic void ring_forget(int b, longint block);
    for (longint k = block * 512; k < block * 512 + 512; k++) begin
      if (b == 0) g_ring[0].u_ring.sample.delete(k);
      else g_ring[1].u_ring.sample.delete(k);
    end
  endfunction

  // The writer never waits. A slot taken over while acquisition still holds its old block gets the overrun flag,
  // as the sample memory marks it.
  task automatic publish_block(int b);
    longint       block = next_block[b];
    block_flags_t flags = '0;
    for (longint k = 0; k < 512; k++) ring_write(b, block * 512 + k, source_sample(b, block * 512 + k));
    flags.band_gen = band_gen_t'(band_gen[b]);
    flags.gap = gap_every[b] > 0 && block % longint'(gap_every[b]) == 0;
    flags.blanked = blank_every[b] > 0 && block % longint'(blank_every[b]) == 0;
    if (block - 16 >= first_block[b] && hold_valid[b] && longint'(hold_block[b]) <= block - 16) begin
      flags.overrun = 1'b1;
      marked_overruns[b]++;
    end
    if (b == 0) begin
      g_ring[0].u_ring.set_flags(block, flags);
      g_ring[0].u_ring.publish(block);
    end else begin
      g_ring[1].u_ring.set_flags(block, flags);
      g_ring[1].u_ring.publish(block);
    end
    nen_acq_dpi_ring_flags(b, block, int'(flags.gap), 0, int'(flags.overrun), int'(flags.blanked), band_gen[b]);
    if (block - longint'(KeepBlocks) >= first_block[b]) ring_forget(b, block - longint'(KeepBlocks));
    published_block[b] <= block_num_t'(block);
    published_valid[b] <= 1'b1;
    last_published[b] = block;
    next_block[b]++;
  endtask

  always @(posedge clk) begin
    for (int b = 0; b < Bands; b++) begin
      if (flush_request[b]) begin
        published_valid[b] <= 1'b0;
        flush_request[b] = 1'b0;
      end else if (rst_n && publishing[b] && next_block[b] <= publish_limit[b]) begin
        if (publish_wait[b] <= 0) begin
          publish_block(b);
          publish_wait[b] = publish_period[b];
        end else begin
          publish_wait[b]--;
        end
      end
    end
  end

  // Band reset: the ring is flushed, the sample counter restarts at zero and the generation advances.
  task automatic band_reset_pulse(int b);
    @(negedge clk);
    band_reset[b] = 1'b1;
    publishing[b] = 1'b0;
    @(negedge clk);
    band_reset[b] = 1'b0;
    if (b == 0) g_ring[0].u_ring.flush();
    else g_ring[1].u_ring.flush();
    flush_request[b] = 1'b1;
    next_block[b]  = 0;
    first_block[b] = 0;
    band_gen[b]    = (band_gen[b] + 1) % 256;
  endtask

  task automatic start_band(int b, source_e kind, string args, longint start, int period);
    publishing[b] = 1'b0;
    if (generator[b] != null) nen_gen_dpi_close(generator[b]);
    generator[b] = null;
    source[b] = kind;
    if (kind == SourceGenerator) begin
      generator[b] = nen_gen_dpi_open(args);
      check(generator[b] != null, {"generator arguments: ", args});
      // the generator starts at sample 0, so skip to the first block
      for (longint k = 0; k < start * 512; k++) void'(nen_gen_dpi_next(generator[b]));
    end
    if (next_block[b] != start) begin
      if (b == 0) g_ring[0].u_ring.flush();
      else g_ring[1].u_ring.flush();
      flush_request[b] = 1'b1;
      @(posedge clk);
    end
    next_block[b] = start;
    first_block[b] = start;
    publish_period[b] = period;
    publish_wait[b] = 0;
    publish_limit[b] = 64'h7fff_ffff_ffff_ffff;
    publishing[b] = 1'b1;
  endtask

  task automatic wait_published(int b, longint block);
    while (!(published_valid[b] && longint'(published_block[b]) >= block)) @(posedge clk);
  endtask

  // ==========================================================================
  // RING PORT MONITOR
  // ==========================================================================

  typedef struct {
    longint cycle;
    longint block;
    int     word;
  } pop_t;

  pop_t pops[Bands][$];

  always @(posedge clk) begin
    for (int b = 0; b < Bands; b++) begin
      if (rst_n && ring_req[b].pop && ring_rsp[b].valid)
        pops[b].push_back('{cycle, longint'(ring_rsp[b].addr.block), int'(ring_rsp[b].addr.word)});
    end
  end

  // ==========================================================================
  // RECORD SINK AND SCOREBOARD
  // ==========================================================================

  typedef struct {
    record_t data;
    longint  cycle;
  } got_t;

  typedef struct {
    acq_job_t job;
    int       status;
    bit       start_known;
    longint   start_block;
    longint   published_at_push;
    bit       drop_snapshot;       // a band reset ended its running capture
    bit       computed;
    int       records;
    int       next_record;
    longint   result_cycle;
    longint   search_cycles;
    longint   used_samples;
    bit       detected;
    longint   best;
    longint   noise;
    int       best_bin;
    int       best_phase;
  } expect_t;

  got_t        got[$];
  expect_t     pending[$];
  expect_t     finished[$];
  int unsigned ready_permille = 700;
  int unsigned records_seen;
  int unsigned results_seen;
  int unsigned results_at_reset;
  bit          prev_valid;
  bit          prev_ready;
  record_t     prev_rec;

  always @(negedge clk) rec_ready = (next_random() % 1000) < ready_permille;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!rec_valid, "record valid in reset");
      prev_valid <= 1'b0;
    end else begin
      if (prev_valid && !prev_ready) begin
        check(rec_valid, "record valid dropped before ready");
        check(rec == prev_rec, "record changed before ready");
      end
      if (rec_valid && rec_ready) begin
        got.push_back('{rec, cycle});
        records_seen++;
      end
      prev_valid <= rec_valid;
      prev_ready <= rec_ready;
      prev_rec   <= rec;
    end
  end

  function automatic string hex_record(record_t r);
    return $sformatf("%032h %032h %032h %032h", r[0], r[1], r[2], r[3]);
  endfunction

  function automatic record_t model_record(int index);
    record_t r;
    for (int beat = 0; beat < 4; beat++) begin
      r[beat][63:0]   = nen_acq_dpi_record_word(index, beat, 0);
      r[beat][127:64] = nen_acq_dpi_record_word(index, beat, 1);
    end
    return r;
  endfunction

  // The sequence number belongs to the DMA and search cycles are measured separately. A capture ended by a band
  // reset reports the flags and points of the words it had read, which depend on timing.
  function automatic record_t compare_mask(record_t model, bit running_reset);
    record_t m = '1;
    m[0][31:16] = '0;
    if (model[0][7:0] == 8'h05) m[2][95:64] = '0;
    if (running_reset) begin
      m[0][47:40] = '0;
      m[0][36:33] = '0;
      m[2][127:96] = '0;
    end
    return m;
  endfunction

  function automatic expect_t compute_expectation(expect_t job_expect, record_t first);
    expect_t e = job_expect;
    int      count;
    if (!e.start_known) e.start_block = longint'(first[0][127:64]) / 512;
    if (e.job.capture == 1 && e.status == StatusDone)
      check(e.start_block > e.published_at_push,
            $sformatf("tag %0d: captured block %0d not after block %0d published at the push", e.job.tag,
                      e.start_block, e.published_at_push));
    model_job(e.job);
    count = nen_acq_dpi_expect(e.status, e.start_block);
    check(count > 0, $sformatf("tag %0d: model has no samples from block %0d", e.job.tag, e.start_block));
    if (e.drop_snapshot) nen_acq_dpi_drop_snapshot();
    check(nen_acq_dpi_result(ResultFftWraps) == 0 && nen_acq_dpi_result(ResultCoherentWraps) == 0 &&
          nen_acq_dpi_result(ResultPowerWraps) == 0,
          $sformatf("tag %0d: the model's sums wrapped in a legal job", e.job.tag));
    e.records = count;
    e.used_samples = nen_acq_dpi_capture_used();
    e.detected = nen_acq_dpi_result(ResultDetected) != 0;
    e.best = nen_acq_dpi_result(ResultBest);
    e.noise = nen_acq_dpi_result(ResultNoise);
    e.best_bin = int'(nen_acq_dpi_result(ResultBestBin));
    e.best_phase = int'(nen_acq_dpi_result(ResultBestPhase));
    e.computed = 1'b1;
    return e;
  endfunction

  always @(posedge clk) begin
    while (got.size() > 0) begin
      automatic got_t g = got.pop_front();
      automatic record_t model;
      automatic record_t mask;
      if (pending.size() == 0) begin
        check(1'b0, {"unexpected record ", hex_record(g.data)});
        continue;
      end
      if (!pending[0].computed) pending[0] = compute_expectation(pending[0], g.data);
      model = model_record(pending[0].next_record);
      mask  = compare_mask(model, pending[0].drop_snapshot);
      check((g.data & mask) == (model & mask),
            $sformatf("tag %0d record %0d of %0d:\n  seen     %s\n  expected %s", pending[0].job.tag,
                      pending[0].next_record, pending[0].records, hex_record(g.data), hex_record(model)));
      pending[0].next_record++;
      if (pending[0].next_record == pending[0].records) begin
        pending[0].result_cycle  = g.cycle;
        pending[0].search_cycles = longint'(g.data[2][95:64]);
        results_seen++;
        finished.push_back(pending.pop_front());
      end
    end
  end

  task automatic wait_results(longint limit = 20_000_000);
    longint start = cycle;
    while (pending.size() > 0 || got.size() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "no result for tag %0d after %0d cycles", pending[0].job.tag, limit);
    end
    @(posedge clk);
  endtask

  // ==========================================================================
  // HOST
  // ==========================================================================

  // Every register access goes through one process, so the host's tasks are expanded once.
  typedef struct {
    bit          read;
    logic [31:0] addr;
    logic [31:0] data;
    axi_resp_e   resp;
  } bus_op_t;

  bus_op_t     bus_queue[$];
  int unsigned bus_issued;
  int unsigned bus_done;
  logic [31:0] bus_data;

  initial begin
    forever begin
      bus_op_t     op;
      logic [31:0] data;
      wait (bus_queue.size() > 0);
      op = bus_queue.pop_front();
      if (op.read) begin
        u_host.read(op.addr, data, op.resp);
        bus_data = data;
      end else begin
        u_host.write(op.addr, op.data, op.resp);
      end
      bus_done++;
    end
  end

  task automatic bus_access(bit read, logic [15:0] offset, logic [31:0] wdata, axi_resp_e resp,
                            output logic [31:0] rdata);
    int unsigned id = bus_issued;
    bus_issued++;
    bus_queue.push_back('{read, Base | {16'd0, offset}, wdata, resp});
    wait (bus_done > id);
    rdata = bus_data;
  endtask

  task automatic reg_write(logic [15:0] offset, logic [31:0] data, axi_resp_e resp = RespOkay);
    logic [31:0] unused;
    bus_access(1'b0, offset, data, resp, unused);
  endtask

  task automatic reg_read(logic [15:0] offset, output logic [31:0] data, input axi_resp_e resp = RespOkay);
    bus_access(1'b1, offset, 32'h0, resp, data);
  endtask

  task automatic reg_check(logic [15:0] offset, logic [31:0] expect_data, logic [31:0] mask = '1);
    logic [31:0] data;
    bus_access(1'b1, offset, 32'h0, RespOkay, data);
    check((data & mask) == (expect_data & mask),
          $sformatf("register %h reads %h, expected %h under mask %h", offset, data, expect_data, mask));
  endtask

  function automatic logic [31:0] job_ctrl(acq_job_t j);
    return {j.requant_shift[3:0], j.noncoherent[5:0], j.coherent[5:0], j.log2_points[3:0], j.half[0],
            j.capture[1:0], j.band[0], j.tag[7:0]};
  endfunction

  task automatic stage_job(acq_job_t j);
    logic [15:0] offset[15] = '{RegJobCtrl, RegJobBlockLo, RegJobBlockHi, RegMixStep, RegResampleStep, RegCodeStep,
                                RegDopplerStart, RegDopplerStep, RegSearch, RegStartChip, RegCodeG1Taps,
                                RegCodeG1Init, RegCodeG2Taps, RegCodeG2Init, RegCodeLength};
    logic [31:0] value[15];
    value[0]  = job_ctrl(j);
    value[1]  = j.block[31:0];
    value[2]  = {9'd0, j.block[54:32]};
    value[3]  = j.mix_step;
    value[4]  = j.resample_step;
    value[5]  = j.code_step;
    value[6]  = j.doppler_start;
    value[7]  = j.doppler_step;
    value[8]  = {j.threshold[15:0], 9'd0, j.bin_count[6:0]};
    value[9]  = {16'd0, j.start_chip[15:0]};
    value[10] = {2'd0, j.g1_output[13:0], 2'd0, j.g1_feedback[13:0]};
    value[11] = {j.g1_restart[15:0], 2'd0, j.g1_init[13:0]};
    value[12] = {2'd0, j.g2_output[13:0], 2'd0, j.g2_feedback[13:0]};
    value[13] = {j.g2_restart[15:0], 2'd0, j.g2_init[13:0]};
    value[14] = {j.source[0], 3'd0, j.memory_base[11:0], j.length[15:0]};
    for (int k = 0; k < 15; k++) reg_write(offset[k], value[k]);
  endtask

  // The records of a job about to be pushed, checked in push order
  function automatic void expect_job(acq_job_t j, int status, bit start_known, longint start);
    expect_t e = '{default: 0};
    e.job = j;
    e.status = status;
    e.start_known = start_known || j.capture == 0;
    e.start_block = (j.capture == 0) ? longint'(j.block) : start;
    e.published_at_push = published_valid[j.band] ? longint'(published_block[j.band]) : -1;
    pending.push_back(e);
  endfunction

  // Stage and push a job whose outcome the test expects.
  task automatic push_job(acq_job_t j, int status = StatusDone, bit start_known = 1'b0, longint start = 0);
    model_job(j);
    check(nen_acq_dpi_job_legal() == 1, $sformatf("tag %0d: test pushes an illegal job", j.tag));
    stage_job(j);
    expect_job(j, status, start_known, start);
    reg_write(RegPush, 32'h1);
  endtask

  function automatic acq_job_t ca_job(int tag, int prn, int log2_points);
    acq_job_t j = '{default: 0};
    int select[32][2] = '{'{2, 6}, '{3, 7}, '{4, 8}, '{5, 9}, '{1, 9}, '{2, 10}, '{1, 8}, '{2, 9}, '{3, 10},
                          '{2, 3}, '{3, 4}, '{5, 6}, '{6, 7}, '{7, 8}, '{8, 9}, '{9, 10}, '{1, 4}, '{2, 5},
                          '{3, 6}, '{4, 7}, '{5, 8}, '{6, 9}, '{1, 3}, '{4, 6}, '{5, 7}, '{6, 8}, '{7, 9},
                          '{8, 10}, '{1, 6}, '{2, 7}, '{3, 8}, '{4, 9}};
    real points_per_sample = real'(1 << log2_points) / 48000.0;
    j.tag = tag;
    j.capture = 1;
    j.log2_points = log2_points;
    j.coherent = 1;
    j.noncoherent = 1;
    j.resample_step = int'(longint'(points_per_sample * 4294967296.0));
    j.requant_shift = (log2_points == 13) ? 3 : 4;
    j.g1_feedback = 32'h204;
    j.g1_output = 32'h200;
    j.g1_init = 32'h3FF;
    j.g2_feedback = 32'h3A6;
    j.g2_output = (1 << (select[prn-1][0] - 1)) | (1 << (select[prn-1][1] - 1));
    j.g2_init = 32'h3FF;
    j.length = 1023;
    j.code_step = int'(longint'(1.023e6 / (real'(1 << log2_points) * 1000.0) * 4294967296.0));
    j.bin_count = 1;
    j.threshold = 768;
    return j;
  endfunction

  function automatic int unsigned hz_step(real hz, int log2_points);
    real v = hz / (real'(1 << log2_points) * 1000.0) * 4294967296.0;
    longint s = longint'(v);  // nearest, ties away from zero
    return int'(s);
  endfunction

  function automatic acq_job_t with_doppler(acq_job_t j, real start_hz, real step_hz, int count);
    acq_job_t r = j;
    r.doppler_start = hz_step(start_hz, int'(j.log2_points));
    r.doppler_step = hz_step(step_hz, int'(j.log2_points));
    r.bin_count = count;
    return r;
  endfunction

  task automatic core_reset();
    rst_n = 1'b0;
    results_at_reset = results_seen;
    pending.delete();
    got.delete();
    nen_acq_dpi_reset();
  endtask

  `include "acq_cases.svh"

  // ==========================================================================
  // MAIN
  // ==========================================================================

  initial begin
    int trials;
    for (int b = 0; b < Bands; b++) begin
      generator[b] = null;
      source[b] = SourceZero;
      publishing[b] = 1'b0;
      band_gen[b] = 0;
      flush_request[b] = 1'b0;
      gap_every[b] = 0;
      blank_every[b] = 0;
      next_block[b] = 0;
      first_block[b] = 0;
    end
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    nen_acq_dpi_limits(int'(CFG.fft_max_points), int'(CFG.snapshot_samples));
    nen_acq_dpi_ring_clear();
    nen_acq_dpi_reset();
    tb_reset(0, 5, 100);
    repeat (3) @(posedge clk);

    if ($value$plusargs("trials=%d", trials)) begin
      run_trials(trials);
    end else if (Small) begin
      case_small_refusals();
      case_small_sizes();
      case_small_full_scale();
      case_second_peak();
      case_replica_span();
    end else begin
      string only = "";
      void'($value$plusargs("case=%s", only));
      if (only == "" || only == "registers") case_registers();
      if (only == "" || only == "sizes") case_fft_sizes();
      if (only == "" || only == "target") case_target();
      if (only == "" || only == "full_scale") case_full_scale();
      if (only == "" || only == "second_peak") case_second_peak();
      if (only == "" || only == "windowed") case_windowed_l5();
      if (only == "" || only == "late") case_late();
      if (only == "" || only == "band_reset") case_band_reset();
      if (only == "" || only == "queue_full") case_queue_full();
      if (only == "" || only == "replica_span") case_replica_span();
      if (only == "" || only == "reset") case_reset_mid_job();
    end

    $display("checks %0d, failures %0d, records %0d, results %0d", checks, failures, records_seen, results_seen);
    if (failures == 0 && checks > 0) $display("PASS");
    $finish;
  end

endmodule
