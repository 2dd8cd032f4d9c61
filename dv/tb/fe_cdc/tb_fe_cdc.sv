// Band FIFO crossing with the sample clock 100 ppm fast, then slow, against the core.
module tb_fe_cdc;

  import nen_pkg::*;

  localparam real CoreHalfPs = 1.0e12 / 384.0e6 / 2.0;
  localparam longint unsigned SamplesPerRun = 40000;
  localparam string GenArgs = "--seed 4 --no-agc --gain 3.0";

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sample_clk;
  logic sample_rst_n;
  logic rf_valid;
  sample_t rf_sample;
  fe_cfg_t cfg;
  logic out_valid;
  fe_sample_t out;
  band_gen_t band_gen;
  logic ring_flush;
  logic time_lost;
  fe_status_t status;

  always #(CoreHalfPs * 1ps) clk = ~clk;

  nen_rf_driver #(
      .PPM (100.0),
      .SEED(11)
  ) u_rf (
      .clk_o   (sample_clk),
      .rst_no  (sample_rst_n),
      .valid_o (rf_valid),
      .sample_o(rf_sample)
  );

  nen_fe dut (
      .sample_clk_i         (sample_clk),
      .sample_rst_ni        (sample_rst_n),
      .rf_valid_i           (rf_valid),
      .rf_i_i               (rf_sample.i),
      .rf_q_i               (rf_sample.q),
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .cfg_commit_i         (1'b0),
      .discontinuity_clear_i(1'b0),
      .out_valid_o          (out_valid),
      .out_o                (out),
      .band_gen_o           (band_gen),
      .ring_flush_o         (ring_flush),
      .time_lost_o          (time_lost),
      .status_o             (status)
  );

  fe_monitor u_monitor (
      .sample_clk_i (sample_clk),
      .sample_rst_ni(sample_rst_n),
      .rf_valid_i   (rf_valid),
      .rf_sample_i  (rf_sample),
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .out_valid_i  (out_valid),
      .out_i        (out),
      .ring_flush_i (ring_flush)
  );

  // CHECKS
  int unsigned checks;
  longint cycles;
  longint pops;
  int unsigned max_occupancy;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "%s", what);
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > 64'd2_000_000) $fatal(1, "watchdog");
    if (rst_n) begin
      check(!time_lost, "time lost without a band reset");
      if (dut.fifo_pop) pops++;
    end
  end

  // Occupancy seen by the write side, to show the FIFO is exercised but never full.
  function automatic logic [3:0] gray_to_binary(logic [3:0] gray);
    return {gray[3], ^gray[3:2], ^gray[3:1], ^gray[3:0]};
  endfunction

  always @(posedge sample_clk) begin
    logic [3:0] used;
    used = dut.u_fifo.wr_ptr_q - gray_to_binary(dut.u_fifo.rd_gray_sync);
    if (32'(used) > max_occupancy) max_occupancy = 32'(used);
  end

  task automatic run_and_check(real ppm, longint unsigned samples);
    longint unsigned start;
    u_rf.set_ppm(ppm);
    start = u_monitor.edge_index;
    wait (u_monitor.edge_index >= start + samples);
    $display("ppm %.0f: %0d samples, %0d outputs so far, %0d FIFO pops", ppm, samples,
             u_monitor.outputs, pops);
  endtask

  initial begin
    cfg = '0;
    cfg.gain = 8'd32;
    if (u_rf.use_generator(GenArgs) != 0) $fatal(1, "generator arguments");
    u_rf.set_gap_permille(5);

    repeat (7) @(posedge clk);
    rst_n = 1'b1;
    u_rf.release_reset();

    run_and_check(100.0, SamplesPerRun);
    run_and_check(-100.0, SamplesPerRun);
    run_and_check(37.0, SamplesPerRun / 4);

    // drain and account for every index
    u_rf.stop_clock = 1'b1;
    repeat (100) @(posedge clk);
    check(u_monitor.last_index == u_monitor.edge_index - 2, $sformatf(
          "last index %0d of %0d captured", u_monitor.last_index, u_monitor.edge_index));
    check(u_monitor.outputs == u_monitor.edge_index - 1, "every captured index delivered once");
    check(u_monitor.fills == u_monitor.first_index, "only the leading fill is overflow");
    check(status.dropped == FeCountWidth'(u_monitor.first_index),
          "dropped only before the write side opened");
    check(status.overflows == FeCountWidth'(u_monitor.fills), "overflow counter");
    check(status.gaps == FeCountWidth'(u_monitor.gaps) && u_monitor.gaps > 100, "gap counter");
    check(status.restarts == '0 && band_gen == '0 && !status.discontinuity, "no restart or event");
    check(pops == longint'(u_monitor.outputs - u_monitor.fills), "one pop per FIFO index");
    check(pops > 64 * 16, "every pointer wrapped");
    check(max_occupancy >= 1 && max_occupancy < 8, $sformatf("FIFO occupancy %0d", max_occupancy));
    $display("max FIFO occupancy %0d, monitor checks %0d, checks %0d", max_occupancy,
             u_monitor.checks, checks);
    if (checks == 0 || u_monitor.checks == 0) $fatal(1, "no checks");
    $display("PASS");
    $finish;
  end

endmodule
