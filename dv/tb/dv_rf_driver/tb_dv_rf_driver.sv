module tb_dv_rf_driver;

  timeunit 1ps;
  timeprecision 1fs;

  import nen_gen_dpi::*;

  localparam real CoreHalfPs = 1.0e12 / 384.0e6 / 2.0;
  localparam string GenArgs = "--seed 5 --ca prn=3,cn0=50,dopp=500";
  localparam longint Samples = 12000;

  logic             core_clk = 1'b0;
  logic             clk0;
  logic             rst0_n;
  logic             valid0;
  nen_pkg::sample_t sample0;
  logic             clk1;
  logic             rst1_n;
  logic             valid1;
  nen_pkg::sample_t sample1;

  int unsigned      checks;
  int unsigned      errors;

  always #(CoreHalfPs * 1ps) core_clk = ~core_clk;

  nen_rf_driver #(
      .PPM (100.0),
      .SEED(7)
  ) u_band0 (
      .clk_o   (clk0),
      .rst_no  (rst0_n),
      .valid_o (valid0),
      .sample_o(sample0)
  );

  nen_rf_driver #(
      .PPM (-100.0),
      .SEED(9)
  ) u_band1 (
      .clk_o   (clk1),
      .rst_no  (rst1_n),
      .valid_o (valid1),
      .sample_o(sample1)
  );

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $fatal(1, "%s", what);
    end
  endfunction

  // WATCHDOG
  initial begin
    #(2ms);
    $fatal(1, "watchdog");
  end

  // BAND 0 MONITOR
  // Samples carry their buffer position, so contiguity is checked without the driver's own counters.
  longint k0;
  int     first0 = -1;
  longint gaps0;
  longint random_gaps0;
  int     resets_seen;
  bit     measuring = 1'b1;
  realtime edge_time[longint];
  longint core_edges;
  longint core_at[longint];

  always @(posedge core_clk) core_edges++;

  always @(posedge clk0) begin
    if (rst0_n) begin
      if (measuring) begin
        edge_time[k0] = $realtime;
        core_at[k0] = core_edges;
      end
      if (k0 >= 100 && k0 < 103) check(!valid0, $sformatf("band 0 index %0d should be a gap", k0));
      check(valid0 == !u_band0.is_gap(k0), "gap record disagrees with valid");
      if (!valid0) begin
        gaps0++;
        if (k0 < 100 || k0 >= 103) random_gaps0++;
        check(sample0 == '0, "gap sample not zero");
      end else begin
        if (first0 < 0) first0 = int'(sample0) - int'(k0 % 256);
        check(int'(sample0) == (first0 + int'(k0 % 256) + 256) % 256,
              $sformatf("band 0 index %0d sample %h out of order", k0, sample0));
      end
      k0++;
    end
  end

  always @(negedge rst0_n) begin
    k0 = 0;
    first0 = -1;
    resets_seen++;
  end

  // BAND 1 MONITOR
  chandle reference;
  longint k1;
  always @(posedge clk1) begin
    if (rst1_n) begin
      automatic byte unsigned expect_value = nen_gen_dpi_next(reference);
      check(valid1, "band 1 has no gaps");
      check(sample1 == expect_value, $sformatf("band 1 index %0d sample %h, generator %h", k1, sample1,
                                               expect_value));
      k1++;
    end
  end

  // STIMULUS
  initial begin
    real  period;
    real  measured;
    longint cycles;
    int     resets_before;
    for (int p = 0; p < 40000; p++) u_band0.push(byte'(p));
    u_band0.add_gap(100, 3);
    u_band0.set_gap_permille(5);
    if (u_band1.use_generator(GenArgs) != 0) $fatal(1, "generator arguments refused");
    reference = nen_gen_dpi_open(GenArgs);

    fork
      u_band0.band_reset(4);
      u_band1.band_reset(7);
    join
    wait (k0 == Samples);

    // period and drift against the core clock
    period = 1.0e12 / (48.0e6 * (1.0 + 100.0e-6));
    measured = (edge_time[11000] - edge_time[1000]) / 1ps;
    check(measured > 10000.0 * period - 2.0 && measured < 10000.0 * period + 2.0,
          $sformatf("10000 periods took %f ps, expected %f", measured, 10000.0 * period));
    cycles = core_at[11000] - core_at[1000];
    check(cycles >= 79991 && cycles <= 79993, $sformatf("%0d core cycles in 10000 samples", cycles));
    check(u_band0.start_offset_ps >= 0.0 && u_band0.start_offset_ps < period, "start phase outside one period");
    check(u_band0.start_offset_ps != u_band1.start_offset_ps, "start phases not drawn per driver");
    check(random_gaps0 > 30 && random_gaps0 < 95, $sformatf("%0d random gaps in %0d samples", random_gaps0, Samples));

    // band reset mid-stream restarts the index and keeps the data contiguous
    u_band0.set_gap_permille(0);
    measuring = 1'b0;
    resets_before = resets_seen;
    u_band0.band_reset(3);
    check(resets_seen == resets_before + 1, "second band reset not seen");
    wait (k0 == 500);
    check(u_band0.index >= 500 && u_band0.index <= 501, "driver index did not restart");
    check(k1 > 5000, "band 1 stalled");
    check(u_band0.underruns == 0, "band 0 ran out of samples");

    tb_verdict(checks, errors);
  end

  `include "nen_tb_verdict.svh"

endmodule
