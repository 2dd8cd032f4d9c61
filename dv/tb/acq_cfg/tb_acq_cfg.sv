// Configuration check of the acquisition unit against the width of its point counts.
module tb_acq_cfg;
  import nen_pkg::*;
  import nen_acq_pkg::*;

  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic nen_cfg_t with_sizes(int unsigned points, int unsigned snapshot);
    nen_cfg_t cfg = NEN_CFG_DEFAULT;
    cfg.fft_max_points   = points;
    cfg.snapshot_samples = snapshot;
    return cfg;
  endfunction

  // LARGEST ACCEPTED JOB
  // The register check takes a job of Ncoh * Nnc * N points up to the snapshot size, so the
  // unit's point count must hold that many points whenever the configuration is legal. A legal
  // flag of 2 leaves the outcome of the configuration check free.
  task automatic check_sizes(string name, nen_cfg_t cfg, int unsigned legal_expected);
    acq_job_t job;
    longint unsigned points;
    longint unsigned carried;
    checks++;
    if (legal_expected != 2 && acq_cfg_legal(cfg) != legal_expected[0]) begin
      failures++;
      $display("FAIL %s: acq_cfg_legal %0d, expected %0d", name, acq_cfg_legal(cfg),
               legal_expected);
    end
    if (!acq_cfg_legal(cfg)) return;

    job = '0;
    job.log2_points = 4'($clog2(cfg.fft_max_points));
    job.coherent = 6'(cfg.snapshot_samples / cfg.fft_max_points);
    job.noncoherent = 6'd1;
    points = longint'(acq_points(job));
    carried = longint'(AcqPointCountWidth'(acq_points(job)));
    checks++;
    if (points > longint'(cfg.snapshot_samples) || 32'(job.coherent) > AcqMaxSums) return;
    if (carried != points) begin
      failures++;
      $display("FAIL %s: legal, and a job of %0d points is accepted but carried as %0d points",
               name, points, carried);
    end
  endtask

  initial begin
    check_sizes("NEN_CFG_DEFAULT", NEN_CFG_DEFAULT, 1);
    check_sizes("NEN_CFG_SMALL", NEN_CFG_SMALL, 1);
    check_sizes("2,048 points, 8,192 samples", with_sizes(2048, 8192), 1);
    check_sizes("8,192 points, 4,096 samples", with_sizes(8192, 4096), 0);
    check_sizes("8,192 points, 65,536 samples", with_sizes(8192, 65536), 2);
    $display("acq_cfg: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "acq_cfg: %0d failures", failures);
    $display("PASS");
    $finish;
  end

endmodule
