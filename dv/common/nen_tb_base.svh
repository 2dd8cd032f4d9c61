// Clock, reset, cycle count, watchdog and seed of a testbench, included in its module.
// The module sets TbHalfPeriod (in its own time unit) and TbWatchdogCycles before the include,
// and defines NEN_TB_LOOP_DPI first to import the loop reference model, or NEN_TB_HOST with
// TbHostSeed for a register host u_host on host_req and host_rsp.

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog_start = 0;  // a testbench of several scenarios moves it forward
  longint unsigned watchdog_cycles = TbWatchdogCycles;  // or sets its own limit

  always #(TbHalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - watchdog_start > watchdog_cycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // RESET
  // The release comes release_delay after a rising edge. Between a rising and a falling edge it
  // lets the next cycle carry an access, which is how the first cycle after a reset is tested.
  task automatic tb_reset(input int unsigned assert_delay, input int unsigned cycles,
                          input int unsigned release_delay);
    #(assert_delay) rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(release_delay) rst_n = 1'b1;
  endtask

  // SEED
  // $urandom starts from +seed=N when given, else from the testbench's own value.
  function automatic void tb_seed(input int unsigned fallback);
    int unsigned seed = fallback;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  endfunction

`ifdef NEN_TB_HOST
  // REGISTER HOST
  nen_pkg::axil_req_t host_req;
  nen_pkg::axil_rsp_t host_rsp;

  nen_axil_host #(
      .SEED(TbHostSeed)
  ) u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (host_req),
      .rsp_i (host_rsp)
  );
`endif

`ifdef NEN_TB_LOOP_DPI
  // LOOP REFERENCE MODEL
  import "DPI-C" function void loop_dpi_reset();
  import "DPI-C" function void loop_dpi_coef(
    input int channel,
    input int coef[17]
  );
  import "DPI-C" function void loop_dpi_commit(
    input int channel,
    input int generation
  );
  import "DPI-C" function int loop_dpi_process(
    input int channel,
    input int generation,
    input int mode,
    input int valid,
    input int acc[6],
    output int carr,
    output longint code
  );
  import "DPI-C" function int loop_dpi_range_errors();
`endif
