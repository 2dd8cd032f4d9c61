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

endpackage
