package nen_model_time_dpi;

  import "DPI-C" function chandle nen_model_time_new();
  import "DPI-C" function chandle nen_model_time_new_shift(input longint shift);
  import "DPI-C" function void nen_model_time_free(input chandle h);
  import "DPI-C" function chandle nen_model_time_copy(input chandle h);
  import "DPI-C" function void nen_model_time_commit(input chandle h, input longint w, input int set_rate,
                                                     input int rate, input int set_step,
                                                     input longint step_whole, input int step_frac);
  import "DPI-C" function void nen_model_time_pps_commit(input chandle h, input longint w, input int enable,
                                                         input longint instant_whole, input int instant_frac,
                                                         input longint offset, input longint period);
  import "DPI-C" function void nen_model_time_run(input chandle h, input longint cycle);
  import "DPI-C" function longint nen_model_time_cycle(input chandle h);
  import "DPI-C" function longint nen_model_time_whole(input chandle h);
  import "DPI-C" function int nen_model_time_frac(input chandle h);
  import "DPI-C" function int nen_model_time_edge_pop(input chandle h, output longint cycle, output int error,
                                                      output int late, output longint whole, output int frac);
  import "DPI-C" function longint nen_model_time_pps(input chandle h, input int field);

endpackage
