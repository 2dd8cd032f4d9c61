// Testbench of a code generator that reaches the shared code RAM through a request and grant slice.
module tb_common_slice_code;
  timeunit 1ps; timeprecision 1ps;

  import nen_pkg::*;
  import code_ref_pkg::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int Ports = CFG.bands * CFG.lanes_per_band + 2;
  localparam int PortHost = Ports - 1;
  localparam int unsigned TbHalfPeriod = 1302;
  localparam longint unsigned TbWatchdogCycles = 1_000_000;
  localparam int FillsPerCase = 60;

  typedef enum int {
    KindLfsr,
    KindLfsrSecondary,
    KindMemory,
    KindMemorySecondary
  } kind_e;

  // Latency limits of the code chapter beyond the chip count, with the RAM otherwise idle and with
  // every other port requesting on every cycle, and what the slice may add to them.
  localparam int IdleExtra[4] = '{3, 9, 9, 9};
  localparam int BusyExtra[4] = '{3, 23, 22, 38};
  localparam int SliceExtra = 8;

  `include "nen_tb_base.svh"

  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction

  `include "nen_code_ram_bench.svh"

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                       fill_valid = 1'b0;
  logic                       fill_ready;
  code_fill_req_t             fill_req = '0;
  logic                       done_valid;
  code_fill_rsp_t             done_rsp;
  logic                       gen_valid;
  logic                       gen_ready;
  code_ram_req_t              gen_req;
  code_ram_rsp_t              gen_rsp;

  nen_code #(
      .CFG(CFG)
  ) u_code (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (fill_valid),
      .req_ready_o    (fill_ready),
      .req_i          (fill_req),
      .rsp_valid_o    (done_valid),
      .rsp_ready_i    (1'b1),
      .rsp_o          (done_rsp),
      .ram_req_valid_o(gen_valid),
      .ram_req_ready_i(gen_ready),
      .ram_req_o      (gen_req),
      .ram_rsp_i      (gen_rsp)
  );

  nen_slice_grant #(
      .req_t(code_ram_req_t),
      .rsp_t(code_ram_rsp_t)
  ) u_slice (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (gen_valid),
      .in_ready_o (gen_ready),
      .in_req_i   (gen_req),
      .in_rsp_o   (gen_rsp),
      .out_valid_o(ram_valid[0]),
      .out_ready_i(ram_ready[0]),
      .out_req_o  (ram_req[0]),
      .out_rsp_i  (ram_rsp[0])
  );

  // ==========================================================================
  // OTHER PORTS
  // ==========================================================================
  // The host port loads the RAM, and while busy is set every other port reads on every cycle.
  code_ref ref_model = new();
  logic busy = 1'b0;
  logic loading = 1'b0;
  int loaded = 0;

  for (genvar p = 1; p < Ports; p++) begin : g_port
    logic valid_q;
    code_ram_req_t req_q;
    int next_word = 0;

    assign ram_valid[p] = valid_q;
    assign ram_req[p]   = req_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        req_q   <= '0;
      end else if (!valid_q || ram_ready[p]) begin
        if (valid_q && req_q.write) loaded++;
        valid_q <= 1'b0;
        req_q   <= '0;
        if (p == PortHost && loading && next_word < RamWords) begin
          word_t word = {$urandom(), $urandom()};
          valid_q <= 1'b1;
          req_q.write <= 1'b1;
          req_q.addr <= CodeRamAddrWidth'(next_word);
          req_q.wdata <= word;
          ref_model.ram[next_word] = word;
          next_word++;
        end else if (busy) begin
          valid_q <= 1'b1;
          req_q.addr <= CodeRamAddrWidth'($urandom());
        end
      end
    end
  end

  // ==========================================================================
  // FILLS
  // ==========================================================================
  int worst[2][4];  // largest latency beyond the count, by load and kind
  int fills[2][4];

  function automatic code_cfg_t make_cfg(kind_e kind);
    code_cfg_t cfg;
    if (kind == KindLfsr || kind == KindLfsrSecondary) begin
      cfg = ca_cfg($urandom_range(32, 1));
    end else begin
      cfg = '0;
      cfg.source = CodeMemory;
      cfg.length = 16'd1023;
      cfg.memory_base = CodeRamAddrWidth'($urandom());
    end
    if (kind == KindLfsrSecondary) cfg.secondary_length = 16'd20;
    if (kind == KindMemorySecondary) cfg.secondary_length = 16'd100;
    cfg.secondary_base = CodeRamAddrWidth'($urandom());
    return cfg;
  endfunction

  // A state reached from the start of the code by whole fills, so it is one the generator can hold.
  function automatic code_gen_state_t make_state(code_cfg_t cfg);
    code_gen_state_t state = start_state(cfg);
    logic [WindowChips-1:0] chips;
    int steps = $urandom_range(20);
    if (cfg.secondary_length != 0)
      state.secondary_index = 16'($urandom_range(cfg.secondary_length - 1));
    for (int n = 0; n < steps; n++) begin
      ref_model.fill(cfg, state, $urandom_range(WindowChips, 1), chips, state);
    end
    return state;
  endfunction

  task automatic run_fill(kind_e kind, int load);
    code_fill_req_t request;
    logic [WindowChips-1:0] chips;
    code_gen_state_t after;
    longint start;
    int extra;

    request.cfg = make_cfg(kind);
    request.state = make_state(request.cfg);
    request.count =
        WindowCountWidth'(($urandom_range(3) == 0) ? $urandom_range(WindowChips, 1) : WindowChips);
    ref_model.fill(request.cfg, request.state, int'(request.count), chips, after);

    @(negedge clk);
    fill_valid = 1'b1;
    fill_req   = request;
    @(posedge clk);
    while (!fill_ready) @(posedge clk);
    start = cycle;
    @(negedge clk);
    fill_valid = 1'b0;
    while (!done_valid) @(posedge clk);
    extra = int'(cycle - start) - int'(request.count);

    check(done_rsp.chips == chips && done_rsp.count == request.count && done_rsp.state == after,
          $sformatf("kind %0d: fill of %0d chips differs from the reference", kind, request.count));
    if (extra > worst[load][kind]) worst[load][kind] = extra;
    fills[load][kind]++;

    // the next request waits for the reads of this fill to return
    repeat (8) @(posedge clk);
  endtask

  initial begin
    foreach (worst[l, k]) begin
      worst[l][k] = -1000;
      fills[l][k] = 0;
    end
    tb_seed(32'd4242);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;

    loading = 1'b1;
    while (loaded < RamWords) @(posedge clk);
    loading = 1'b0;
    repeat (4) @(posedge clk);

    for (int load = 0; load < 2; load++) begin
      busy = (load == 1);
      repeat (4) @(posedge clk);
      for (int kind = KindLfsr; kind <= KindMemorySecondary; kind++) begin
        repeat (FillsPerCase) run_fill(kind_e'(kind), load);
      end
    end
    busy = 1'b0;

    for (int kind = KindLfsr; kind <= KindMemorySecondary; kind++) begin
      kind_e named;
      named = kind_e'(kind);
      $display("%s: %0d fills, latency beyond the count %0d idle (limit %0d), %0d busy (limit %0d)",
               named.name(), fills[0][kind] + fills[1][kind], worst[0][kind],
               IdleExtra[kind] + ((kind == KindLfsr) ? 0 : SliceExtra), worst[1][kind],
               BusyExtra[kind] + ((kind == KindLfsr) ? 0 : SliceExtra));
      if (kind == KindLfsr) begin
        check(worst[0][kind] == IdleExtra[kind] && worst[1][kind] == BusyExtra[kind],
              "an LFSR fill without a secondary code takes exactly count + 3");
      end else begin
        check(worst[0][kind] <= IdleExtra[kind] + SliceExtra, $sformatf(
              "%s over its idle limit through the slice", named.name()));
        check(worst[1][kind] <= BusyExtra[kind] + SliceExtra, $sformatf(
              "%s over its busy limit through the slice", named.name()));
      end
    end
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
