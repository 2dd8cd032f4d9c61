// Testbench of the six lane code generators on the shared memory-code RAM, checked against the reference.
module tb_code_fill;
  timeunit 1ps; timeprecision 1ps;

  import nen_pkg::*;
  import code_ref_pkg::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int Lanes = CFG.bands * CFG.lanes_per_band;
  localparam int Ports = Lanes + 2;
  localparam int PortAcq = Lanes;
  localparam int PortHost = Lanes + 1;
  localparam int ScratchBase = 2048;  // host writes here while codes run
  localparam int ScratchWords = 512;
  localparam int TbHalfPeriod = 1302;
  localparam longint TbWatchdogCycles = 4_000_000;

  typedef enum int {
    KindLfsr,
    KindLfsrSecondary,
    KindMemory,
    KindMemorySecondary
  } kind_e;

  // Latency limits of the code chapter, in cycles beyond the chip count: exact for an LFSR code alone, with the
  // RAM otherwise idle, and with every other RAM port requesting on every cycle.
  localparam int LfsrExtra = 3;
  localparam int IdleExtra = 9;
  localparam int BusyExtra[4] = '{3, 23, 22, 38};

  typedef struct packed {
    code_fill_req_t req;
    code_fill_rsp_t rsp;
    logic [5:0]     prn;  // nonzero: first ten chips against the C/A table
  } job_t;

  int unsigned checks = 0;

  `include "dv/common/nen_tb_base.svh"
  `include "dv/common/nen_code_ram_bench.svh"

  // DUT
  logic           [Lanes-1:0] fill_valid;
  logic           [Lanes-1:0] fill_ready;
  code_fill_req_t             fill_req   [Lanes];
  logic           [Lanes-1:0] done_valid;
  logic           [Lanes-1:0] done_ready;
  code_fill_rsp_t             done_rsp   [Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    nen_code #(
        .CFG(CFG)
    ) u_code (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .req_valid_i    (fill_valid[l]),
        .req_ready_o    (fill_ready[l]),
        .req_i          (fill_req[l]),
        .rsp_valid_o    (done_valid[l]),
        .rsp_ready_i    (done_ready[l]),
        .rsp_o          (done_rsp[l]),
        .ram_req_valid_o(ram_valid[l]),
        .ram_req_ready_i(ram_ready[l]),
        .ram_req_o      (ram_req[l]),
        .ram_rsp_i      (ram_rsp[l])
    );
  end

  // REFERENCE AND JOBS
  code_ref model = new();
  job_t jobs[Lanes][$];
  job_t pending[Lanes][$];
  longint accepted_at[Lanes][$];
  int next_job[Lanes];
  int valid_pct[Lanes];
  int ready_pct[Lanes];
  bit lane_run[Lanes];
  int latency_mode = 0;  // 0 none, 1 RAM idle, 2 RAM busy
  bit request_in_reset = 0;  // drivers raise valid while reset is asserted
  int extra_max[4] = '{0, 0, 0, 0};
  int fills_done = 0;

  function automatic kind_e kind_of(code_cfg_t cfg);
    if (cfg.source == CodeMemory)
      return (cfg.secondary_length != 0) ? KindMemorySecondary : KindMemory;
    return (cfg.secondary_length != 0) ? KindLfsrSecondary : KindLfsr;
  endfunction

  function automatic code_gen_state_t add_job(int lane, code_cfg_t cfg, code_gen_state_t state,
                                              int count, int prn = 0);
    job_t job;
    logic [WindowChips-1:0] chips;
    code_gen_state_t after;
    model.fill(cfg, state, count, chips, after);
    job.req.cfg = cfg;
    job.req.state = state;
    job.req.count = WindowCountWidth'(count);
    job.rsp.chips = chips;
    job.rsp.count = WindowCountWidth'(count);
    job.rsp.state = after;
    job.prn = 6'(prn);
    jobs[lane].push_back(job);
    return after;
  endfunction

  // Chained fills over total chips, each starting where the previous one ended.
  function automatic code_gen_state_t add_chain(int lane, code_cfg_t cfg, code_gen_state_t state,
                                                int total, bit full = 0);
    while (total > 0) begin
      int count = full ? WindowChips : $urandom_range(1, WindowChips);
      if (count > total) count = total;
      state = add_job(lane, cfg, state, count);
      total -= count;
    end
    return state;
  endfunction

  // Reference state after n chips, without making jobs.
  function automatic code_gen_state_t advance(code_cfg_t cfg, code_gen_state_t state, int n);
    logic [WindowChips-1:0] chips;
    while (n > 0) begin
      int count = (n > WindowChips) ? WindowChips : n;
      model.fill(cfg, state, count, chips, state);
      n -= count;
    end
    return state;
  endfunction

  // CONFIGURATIONS
  // 13-stage pair in the L5 arrangement, XA short-cycled at 8190 and both truncated at 10,230 chips.
  function automatic code_cfg_t l5_cfg(int xb_init);
    code_cfg_t cfg = '0;
    cfg.source = CodeLfsr;
    cfg.g1_feedback = 14'h1B00;
    cfg.g1_output = 14'h1000;
    cfg.g1_init = 14'h1FFF;
    cfg.g1_restart = 16'd8190;
    cfg.g2_feedback = 14'h18ED;
    cfg.g2_output = 14'h1000;
    cfg.g2_init = LfsrWidth'(xb_init);
    cfg.length = 16'd10230;
    return cfg;
  endfunction

  // 14-stage pair with a restart on each register, several output stages and truncation.
  function automatic code_cfg_t wide_cfg(int g1_init, int g2_init);
    code_cfg_t cfg = '0;
    cfg.source = CodeLfsr;
    cfg.g1_feedback = 14'h2221;
    cfg.g1_output = 14'h2010;
    cfg.g1_init = LfsrWidth'(g1_init);
    cfg.g1_restart = 16'd12000;
    cfg.g2_feedback = 14'h2015;
    cfg.g2_output = 14'h2104;
    cfg.g2_init = LfsrWidth'(g2_init);
    cfg.g2_restart = 16'd7000;
    cfg.length = 16'd15000;
    return cfg;
  endfunction

  function automatic bit region_free(int base, int words);
    for (int i = 0; i < words; i++) begin
      int word = (base + i) % RamWords;
      if (word >= ScratchBase && word < ScratchBase + ScratchWords) return 0;
    end
    return 1;
  endfunction

  function automatic int pick_base(int chips);
    int words = (chips + 63) / 64;
    int base;
    do base = $urandom_range(0, RamWords - 1); while (!region_free(base, words));
    return base;
  endfunction

  function automatic code_cfg_t memory_cfg(int length, int secondary_length);
    code_cfg_t cfg = '0;
    cfg.source = CodeMemory;
    cfg.length = CodeChipWidth'(length);
    cfg.memory_base = CodeRamAddrWidth'(pick_base(length));
    cfg.secondary_length = CodeChipWidth'(secondary_length);
    cfg.secondary_base = CodeRamAddrWidth'(pick_base(secondary_length));
    cfg.subcarrier = 16'h00FF;
    return cfg;
  endfunction

  function automatic code_cfg_t with_secondary(code_cfg_t cfg, int secondary_length);
    cfg.secondary_length = CodeChipWidth'(secondary_length);
    cfg.secondary_base   = CodeRamAddrWidth'(pick_base(secondary_length));
    return cfg;
  endfunction

  function automatic code_gen_state_t random_state(code_cfg_t cfg);
    code_gen_state_t state;
    int length = (cfg.length == 0) ? 65536 : int'(cfg.length);
    state.g1_state = LfsrWidth'($urandom);
    state.g2_state = LfsrWidth'($urandom);
    state.g1_count = (cfg.g1_restart == 0) ? CodeChipWidth'($urandom) :
        CodeChipWidth'($urandom_range(0, int'(cfg.g1_restart) - 1));
    state.g2_count = (cfg.g2_restart == 0) ? CodeChipWidth'($urandom) :
        CodeChipWidth'($urandom_range(0, int'(cfg.g2_restart) - 1));
    // Half the windows start close to a code epoch.
    if ($urandom_range(0, 1) == 0)
      state.chip = CodeChipWidth'(length - $urandom_range(1, 200 < length ? 200 : length));
    else state.chip = CodeChipWidth'($urandom_range(0, length - 1));
    state.secondary_index = (cfg.secondary_length == 0) ? '0 :
        CodeChipWidth'($urandom_range(0, int'(cfg.secondary_length) - 1));
    return state;
  endfunction

  function automatic code_cfg_t random_cfg();
    int pick = $urandom_range(0, 7);
    int lengths[8] = '{1, 2, 63, 64, 65, 1023, 4092, 10230};
    int secondary_lengths[8] = '{0, 1, 5, 10, 20, 64, 100, 1800};
    code_cfg_t cfg;
    case (pick)
      0: cfg = ca_cfg($urandom_range(1, 32));
      1: cfg = l5_cfg($urandom_range(1, 8191));
      2: cfg = wide_cfg($urandom_range(1, 16383), $urandom_range(1, 16383));
      3: begin
        cfg = ca_cfg($urandom_range(1, 32));
        cfg.length = CodeChipWidth'($urandom_range(1, 300));
      end
      default: cfg = memory_cfg(lengths[$urandom_range(0, 7)], 0);
    endcase
    if ($urandom_range(0, 2) == 0)
      cfg = with_secondary(cfg, secondary_lengths[$urandom_range(0, 7)]);
    return cfg;
  endfunction

  // LANE DRIVERS
  for (genvar l = 0; l < Lanes; l++) begin : g_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        fill_valid[l] <= request_in_reset && next_job[l] < jobs[l].size();
        if (next_job[l] < jobs[l].size()) fill_req[l] <= jobs[l][next_job[l]].req;
        done_ready[l] <= 1'b0;
        pending[l].delete();
        accepted_at[l].delete();
      end else begin
        automatic int n = next_job[l];

        if (fill_valid[l] && fill_ready[l]) begin
          pending[l].push_back(jobs[l][n]);
          accepted_at[l].push_back(cycle);
          n++;
          next_job[l] = n;
        end

        if (!fill_valid[l] || fill_ready[l]) begin
          if (lane_run[l] && n < jobs[l].size() && $urandom_range(0, 99) < valid_pct[l]) begin
            fill_valid[l] <= 1'b1;
            fill_req[l]   <= jobs[l][n].req;
          end else begin
            fill_valid[l] <= 1'b0;
          end
        end

        if (done_valid[l] && done_ready[l]) begin
          job_t job;
          int latency;
          int extra;
          kind_e kind;

          if (pending[l].size() == 0) $fatal(1, "lane %0d: response without a request", l);
          job = pending[l].pop_front();
          latency = int'(cycle - accepted_at[l].pop_front());
          extra = latency - int'(job.req.count);
          kind = kind_of(job.req.cfg);

          if (done_rsp[l] !== job.rsp) begin
            $display("lane %0d: source %0d length %0d secondary %0d count %0d from chip %0d", l,
                     job.req.cfg.source, job.req.cfg.length, job.req.cfg.secondary_length,
                     job.req.count, job.req.state.chip);
            $display("  expected chips %h state %h", job.rsp.chips, job.rsp.state);
            $display("  seen     chips %h state %h", done_rsp[l].chips, done_rsp[l].state);
            $fatal(1, "lane %0d: fill differs from the reference", l);
          end
          checks++;
          fills_done++;

          if (job.prn != 0) begin
            automatic int first = 0;
            for (int i = 0; i < 10; i++) first = (first << 1) | int'(done_rsp[l].chips[i]);
            if (first != CaFirstChips[job.prn-1]) begin
              $fatal(1, "PRN %0d: first chips %o, expected %o", job.prn, first,
                     CaFirstChips[job.prn-1]);
            end
            checks++;
          end

          if (latency_mode != 0) begin
            if (extra > extra_max[kind]) extra_max[kind] = extra;
            if (kind == KindLfsr && extra != LfsrExtra) begin
              $fatal(1, "lane %0d: LFSR fill of %0d chips took %0d cycles", l, job.req.count,
                     latency);
            end
            if (extra > ((latency_mode == 1) ? IdleExtra : BusyExtra[kind])) begin
              $fatal(1, "lane %0d: fill of kind %0d with %0d chips from chip %0d took %0d cycles",
                     l, kind, job.req.count, job.req.state.chip, latency);
            end
            checks++;
          end
        end

        done_ready[l] <= $urandom_range(0, 99) < ready_pct[l];
      end
    end
  end

  // RAM PORTS OF THE TESTBENCH
  // The acquisition port reads, the host port writes and reads.
  localparam int TbPorts = 2;
  int port_pct[TbPorts];
  int port_mode[TbPorts];  // 0 idle, 1 reads, 2 host load, 3 reads and scratch writes
  word_t load_data[$];
  int load_addr[$];
  int port_served[TbPorts];

  for (genvar p = 0; p < TbPorts; p++) begin : g_port
    localparam int Port = Lanes + p;

    always @(posedge clk) begin
      if (!rst_n) begin
        ram_valid[Port] <= request_in_reset;
        ram_req[Port] <= '0;
        ram_req[Port].addr <= CodeRamAddrWidth'($urandom);
        code_reads[Port].delete();
      end else begin
        if (ram_valid[Port] && ram_ready[Port]) begin
          port_served[p]++;
          if (ram_req[Port].write) begin
            model.ram[ram_req[Port].addr] = ram_req[Port].wdata;
          end else begin
            code_read_granted(Port, model.ram[ram_req[Port].addr]);
          end
        end

        code_read_check(Port);

        if (!ram_valid[Port] || ram_ready[Port]) begin
          automatic code_ram_req_t req = '0;
          automatic bit go = $urandom_range(0, 99) < port_pct[p];
          case (port_mode[p])
            1: req.addr = CodeRamAddrWidth'($urandom);
            2: begin
              go = go && load_addr.size() != 0;
              if (go) begin
                req.write = 1'b1;
                req.addr  = CodeRamAddrWidth'(load_addr.pop_front());
                req.wdata = load_data.pop_front();
              end
            end
            3: begin
              req.write = (Port == PortHost) && $urandom_range(0, 1);
              req.addr = req.write ? CodeRamAddrWidth'(
                  ScratchBase + $urandom_range(0, ScratchWords - 1)) : CodeRamAddrWidth'($urandom);
              req.wdata = {$urandom, $urandom};
            end
            default: go = 0;
          endcase
          ram_valid[Port] <= go;
          ram_req[Port]   <= req;
        end
      end
    end
  end

  // Only the testbench ports may request while a lane is held in reset.
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && (fill_ready != '0 || ram_ready != '0 || done_valid != '0)) begin
      $fatal(1, "a port accepted or offered a transfer in reset");
    end
  end

  // SEQUENCE
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic run_lanes(int valid, int ready);
    for (int l = 0; l < Lanes; l++) begin
      valid_pct[l] = valid;
      ready_pct[l] = ready;
      lane_run[l]  = 1;
    end
    forever begin
      bit busy;
      busy = 0;
      @(posedge clk);
      for (int l = 0; l < Lanes; l++) begin
        if (next_job[l] < jobs[l].size() || pending[l].size() != 0) busy = 1;
      end
      if (!busy) break;
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_run[l] = 0;
      jobs[l].delete();
      next_job[l] = 0;
    end
  endtask

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    tb_reset(0, cycles, TbHalfPeriod);
  endtask

  task automatic build_random_jobs(int per_lane);
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < per_lane; k++) begin
        code_cfg_t cfg = random_cfg();
        void'(add_job(l, cfg, random_state(cfg), $urandom_range(0, WindowChips)));
      end
    end
  endtask

  initial begin
    code_cfg_t cfg;
    code_gen_state_t state;

    int unsigned seed = 1;
    rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    for (int l = 0; l < Lanes; l++) begin
      lane_run[l] = 0;
      next_job[l] = 0;
    end
    for (int p = 0; p < TbPorts; p++) begin
      port_mode[p] = 0;
      port_pct[p] = 0;
      port_served[p] = 0;
    end

    // RAM image, loaded through the host port
    for (int a = 0; a < RamWords; a++) begin
      load_addr.push_back(a);
      load_data.push_back({$urandom, $urandom});
    end

    wait_cycles(5);
    reset_pulse(4);
    port_mode[1] = 2;
    port_pct[1]  = 100;
    while (load_addr.size() != 0) @(posedge clk);
    wait_cycles(10);
    port_mode[1] = 0;
    if (port_served[1] != RamWords) $fatal(1, "host load wrote %0d words", port_served[1]);

    // Latency, one lane alone with no backpressure
    latency_mode = 1;
    for (int count = 0; count <= WindowChips; count += 16) begin
      cfg = ca_cfg(count % 32 + 1);
      void'(add_job(0, cfg, random_state(cfg), count));
      cfg = memory_cfg(1023, 0);
      void'(add_job(0, cfg, random_state(cfg), count));
      cfg = with_secondary(ca_cfg(7), 20);
      void'(add_job(0, cfg, random_state(cfg), count));
      cfg = memory_cfg(10230, 100);
      void'(add_job(0, cfg, random_state(cfg), count));
    end
    // Codes that fit in one word read it once per fill.
    for (int i = 0; i < 8; i++) begin
      cfg = memory_cfg((i < 4) ? i + 1 : $urandom_range(1, 64), 0);
      void'(add_job(0, cfg, random_state(cfg), WindowChips));
      cfg = with_secondary(ca_cfg(i + 1), (i < 4) ? i + 1 : $urandom_range(1, 64));
      cfg.length = CodeChipWidth'((i < 4) ? 1 : $urandom_range(1, 4));
      void'(add_job(0, cfg, random_state(cfg), WindowChips));
    end
    void'(add_job(0, ca_cfg(3), start_state(ca_cfg(3)), WindowChips));
    run_lanes(100, 100);
    $display(
        "latency beyond the count, RAM idle: %0d %0d %0d %0d (LFSR, with secondary, memory, with secondary)",
        extra_max[0], extra_max[1], extra_max[2], extra_max[3]);
    latency_mode = 0;

    if (ca_cfg(1) !== CodeCfgGpsCa) $fatal(1, "C/A preset differs from PRN 1 of the table");
    checks++;

    // C/A PRNs 1 to 32 on lane 0, over an epoch, with the first ten chips of each checked against the table
    for (int prn = 1; prn <= 32; prn++) begin
      cfg   = ca_cfg(prn);
      state = add_job(0, cfg, start_state(cfg), WindowChips, prn);
      state = add_chain(0, cfg, state, 1023 + 200 - WindowChips);
    end

    // 13-stage pair over a whole 10,230-chip period and into the next, and near its epochs with NH10
    cfg = l5_cfg(13'h0A5B);
    void'(add_chain(1, cfg, start_state(cfg), 10230 + 400, 1));
    cfg = with_secondary(l5_cfg(13'h1234), 10);
    for (int i = 0; i < 6; i++) begin
      state = advance(cfg, start_state(cfg), 10230 - $urandom_range(1, 180));
      state.secondary_index = CodeChipWidth'($urandom_range(0, 9));
      void'(add_chain(1, cfg, state, 600));
    end

    // 14-stage pair with restarts and truncation over a whole period, then random states
    cfg = wide_cfg(14'h2F31, 14'h0777);
    void'(add_chain(2, cfg, start_state(cfg), 15000 + 300));
    for (int i = 0; i < 40; i++) begin
      cfg = wide_cfg($urandom_range(1, 16383), $urandom_range(1, 16383));
      void'(add_chain(2, cfg, random_state(cfg), 400));
    end

    // Memory codes of many lengths, across their epochs
    for (int i = 0; i < 10; i++) begin
      automatic int lengths[10] = '{1, 2, 63, 64, 65, 127, 128, 1023, 4092, 10230};
      cfg   = memory_cfg(lengths[i], 0);
      state = random_state(cfg);
      void'(add_chain(3, cfg, state, (lengths[i] < 2000 ? lengths[i] : 300) + 300));
    end
    cfg = memory_cfg(10230, 0);
    cfg.memory_base = 12'd4000;  // wraps past the last word
    void'(add_chain(3, cfg, start_state(cfg), 10230 + 100, 1));
    cfg = memory_cfg(65535, 0);
    cfg.memory_base = 12'd3072;
    state = start_state(cfg);
    state.chip = 16'd65400;
    void'(add_chain(3, cfg, state, 600));

    // Secondary codes on LFSR and memory primaries, including short primaries with many epochs per fill
    for (int i = 0; i < 10; i++) begin
      automatic int secondary_lengths[10] = '{1, 5, 10, 20, 25, 64, 65, 100, 1800, 4000};
      cfg = with_secondary(ca_cfg(i + 1), secondary_lengths[i]);
      cfg.length = CodeChipWidth'($urandom_range(1, 12));
      void'(add_chain(4, cfg, random_state(cfg), 500));
      cfg = with_secondary(ca_cfg(i + 11), secondary_lengths[i]);
      void'(add_chain(4, cfg, random_state(cfg), 400));
      cfg = memory_cfg(4092, secondary_lengths[i]);
      void'(add_chain(4, cfg, random_state(cfg), 400));
      cfg = memory_cfg($urandom_range(1, 130), secondary_lengths[i]);
      void'(add_chain(4, cfg, random_state(cfg), 500));
    end

    // Back-to-back fills from unrelated states and configurations
    for (int i = 0; i < 300; i++) begin
      cfg = random_cfg();
      void'(add_job(5, cfg, random_state(cfg), $urandom_range(0, WindowChips)));
    end

    port_mode[0] = 1;
    port_pct[0]  = 40;
    port_mode[1] = 3;
    port_pct[1]  = 30;
    run_lanes(70, 60);
    $display("directed and random fills done: %0d", fills_done);

    // Every port requesting on every cycle
    port_pct[0] = 100;
    port_mode[1] = 1;
    port_pct[1] = 100;
    latency_mode = 2;
    extra_max = '{0, 0, 0, 0};
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 120; i++) begin
        if (i % 4 == 3) cfg = with_secondary(ca_cfg(i % 32 + 1), (i % 8 == 3) ? 20 : 100);
        else cfg = memory_cfg((i % 2) ? 10230 : 1023, (i % 3 == 0) ? ((i % 6 == 0) ? 20 : 100) : 0);
        state = random_state(cfg);
        // Windows that start on the last chip of a word, of a period, or of a secondary word
        case (i % 5)
          0: if ((state.chip | 16'h003F) < cfg.length) state.chip[5:0] = 6'd63;
          1: begin
            state.chip = cfg.length - 1'b1;
            if (cfg.secondary_length == 100)
              state.secondary_index = ($urandom_range(0, 1) != 0) ? 16'd63 : 16'd99;
          end
          default: ;
        endcase
        void'(add_job(l, cfg, state, WindowChips - (i % 7)));
      end
    end
    run_lanes(100, 100);
    $display(
        "latency beyond the count, RAM busy: %0d %0d %0d %0d (LFSR, with secondary, memory, with secondary)",
        extra_max[0], extra_max[1], extra_max[2], extra_max[3]);
    latency_mode = 0;

    // Reset in mid-traffic, then a host read in the first cycle after it
    port_pct[0]  = 50;
    port_mode[1] = 3;
    port_pct[1]  = 50;
    build_random_jobs(40);
    fork
      run_lanes(80, 80);
      begin
        wait_cycles(1500);
        reset_pulse(3);
      end
    join_any
    disable fork;
    for (int l = 0; l < Lanes; l++) begin
      lane_run[l] = 0;
      jobs[l].delete();
      next_job[l] = 0;
    end
    port_mode[0] = 0;
    port_mode[1] = 0;
    // Every port and lane holds a request through the reset into its first cycle after it.
    build_random_jobs(40);
    for (int l = 0; l < Lanes; l++) next_job[l] = 0;
    request_in_reset = 1;
    port_served = '{0, 0};
    reset_pulse(5);
    request_in_reset = 0;
    port_mode[0] = 1;
    port_pct[0] = 50;
    port_mode[1] = 3;
    wait_cycles(Ports + 2);
    if (port_served[0] == 0 || port_served[1] == 0)
      $fatal(1, "request held through reset not served");
    run_lanes(80, 80);
    port_mode[0] = 0;
    port_mode[1] = 0;
    wait_cycles(20);

    if (checks == 0) $fatal(1, "no checks ran");
    $display("%0d fills, %0d checks", fills_done, checks);
    $display("PASS");
    $finish;
  end

endmodule
