package nen_model_acq_dpi;

  // TRANSFORMS
  // A block is put point by point in stream order, run, and read back in stream order: the forward transform takes
  // natural order and gives bit-reversed order, the inverse takes bit-reversed order and gives natural order.
  import "DPI-C" function void nen_acq_dpi_fft_put(input int position, input int re, input int im);
  import "DPI-C" function int nen_acq_dpi_fft_run(input int inverse, input int log2_points);
  import "DPI-C" function void nen_acq_dpi_fft_get(input int position, output int re, output int im);
  import "DPI-C" function int nen_acq_dpi_bitrev(input int position, input int log2_points);
  import "DPI-C" function int nen_acq_dpi_twiddle_cos(input int t);
  import "DPI-C" function int nen_acq_dpi_twiddle_sin(input int t);

  // ROTATION
  import "DPI-C" function void nen_acq_dpi_rotate(input int i, input int q, input int phase, output int wi,
                                                  output int wq);

  // RING STORE AND CODE RAM
  import "DPI-C" function void nen_acq_dpi_ring_clear();
  import "DPI-C" function void nen_acq_dpi_ring_write(input int band, input longint index, input int sample);
  import "DPI-C" function void nen_acq_dpi_ring_flags(input int band, input longint block, input int gap,
                                                      input int overflow, input int overrun, input int blanked,
                                                      input int band_gen);
  import "DPI-C" function int nen_acq_dpi_ring_copy(input int band, input chandle ring, input longint first,
                                                    input longint last);
  import "DPI-C" function void nen_acq_dpi_code_ram_write(input int addr, input longint data);

  // JOBS
  import "DPI-C" function void nen_acq_dpi_job_clear();
  import "DPI-C" function void nen_acq_dpi_job_field(input int field, input longint value);
  import "DPI-C" function void nen_acq_dpi_limits(input int max_points, input int snapshot_points);
  import "DPI-C" function int nen_acq_dpi_job_legal();
  import "DPI-C" function int nen_acq_dpi_job_points();
  import "DPI-C" function void nen_acq_dpi_reset();
  import "DPI-C" function int nen_acq_dpi_expect(input int status, input longint start_block);
  import "DPI-C" function void nen_acq_dpi_drop_snapshot();
  import "DPI-C" function longint nen_acq_dpi_capture_used();
  import "DPI-C" function longint nen_acq_dpi_record_word(input int record, input int beat, input int half);
  import "DPI-C" function longint nen_acq_dpi_result(input int field);
  import "DPI-C" function longint nen_acq_dpi_table(input int bin, input int lag);
  import "DPI-C" function int nen_acq_dpi_snapshot_save(input string path);
  import "DPI-C" function int nen_acq_dpi_replica_value(input int p);
  import "DPI-C" function string nen_acq_dpi_chips_file(input int base, input int length);
  import "DPI-C" function void nen_acq_dpi_remove_file(input string path);

  localparam int StatusDone = 0;
  localparam int StatusLate = 1;
  localparam int StatusBandReset = 2;
  localparam int StatusNoSnapshot = 3;

  localparam int ResultDetected = 0;
  localparam int ResultBest = 1;
  localparam int ResultBestBin = 2;
  localparam int ResultBestPhase = 3;
  localparam int ResultSecondValid = 4;
  localparam int ResultNoise = 5;
  localparam int ResultFftWraps = 6;
  localparam int ResultCoherentWraps = 7;
  localparam int ResultPowerWraps = 8;
  localparam int ResultStatus = 9;
  localparam int ResultSecond = 10;
  localparam int ResultSecondBin = 11;
  localparam int ResultSecondPhase = 12;

  // job fields as the staging registers hold them
  typedef struct {
    int unsigned tag;
    int unsigned band;
    int unsigned capture;
    longint unsigned block;
    int unsigned mix_step;
    int unsigned resample_step;
    int unsigned requant_shift;
    int unsigned log2_points;
    int unsigned half;
    int unsigned coherent;
    int unsigned noncoherent;
    int unsigned source;
    int unsigned g1_feedback;
    int unsigned g1_output;
    int unsigned g1_init;
    int unsigned g1_restart;
    int unsigned g2_feedback;
    int unsigned g2_output;
    int unsigned g2_init;
    int unsigned g2_restart;
    int unsigned length;
    int unsigned memory_base;
    int unsigned start_chip;
    int unsigned code_step;
    int unsigned doppler_start;
    int unsigned doppler_step;
    int unsigned bin_count;
    int unsigned threshold;
  } acq_job_t;

  function automatic void model_job(acq_job_t j);
    nen_acq_dpi_job_clear();
    nen_acq_dpi_job_field(0, longint'(j.tag));
    nen_acq_dpi_job_field(1, longint'(j.band));
    nen_acq_dpi_job_field(2, longint'(j.capture));
    nen_acq_dpi_job_field(3, longint'(j.block));
    nen_acq_dpi_job_field(4, longint'(j.mix_step));
    nen_acq_dpi_job_field(5, longint'(j.resample_step));
    nen_acq_dpi_job_field(6, longint'(j.requant_shift));
    nen_acq_dpi_job_field(7, longint'(j.log2_points));
    nen_acq_dpi_job_field(8, longint'(j.half));
    nen_acq_dpi_job_field(9, longint'(j.coherent));
    nen_acq_dpi_job_field(10, longint'(j.noncoherent));
    nen_acq_dpi_job_field(11, longint'(j.source));
    nen_acq_dpi_job_field(12, longint'(j.g1_feedback));
    nen_acq_dpi_job_field(13, longint'(j.g1_output));
    nen_acq_dpi_job_field(14, longint'(j.g1_init));
    nen_acq_dpi_job_field(15, longint'(j.g1_restart));
    nen_acq_dpi_job_field(16, longint'(j.g2_feedback));
    nen_acq_dpi_job_field(17, longint'(j.g2_output));
    nen_acq_dpi_job_field(18, longint'(j.g2_init));
    nen_acq_dpi_job_field(19, longint'(j.g2_restart));
    nen_acq_dpi_job_field(20, longint'(j.length));
    nen_acq_dpi_job_field(21, longint'(j.memory_base));
    nen_acq_dpi_job_field(22, longint'(j.start_chip));
    nen_acq_dpi_job_field(23, longint'(j.code_step));
    nen_acq_dpi_job_field(24, longint'(j.doppler_start));
    nen_acq_dpi_job_field(25, longint'(j.doppler_step));
    nen_acq_dpi_job_field(26, longint'(j.bin_count));
    nen_acq_dpi_job_field(27, longint'(j.threshold));
  endfunction

endpackage
