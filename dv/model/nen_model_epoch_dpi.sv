package nen_model_epoch_dpi;

  import "DPI-C" function chandle nen_model_epoch_new(input int number, input longint band0_index,
                                                      input longint band1_index);
  import "DPI-C" function void nen_model_epoch_free(input chandle h);
  import "DPI-C" function void nen_model_epoch_channels(input chandle h, input int channels);
  import "DPI-C" function void nen_model_epoch_entry(
    input chandle h, input int channel, input int kind, input int locked, input int generation, input int mode,
    input int flags, input longint code_frac, input int code_chip, input int code_epoch, input int carr_phase,
    input int carr_whole, input int dump_count);
  import "DPI-C" function void nen_model_epoch_absence(input chandle h, input int lost0, input int lost1,
                                                       input int cut);
  import "DPI-C" function void nen_model_epoch_time(input chandle h, input int band, input int measured,
                                                    input int damaged, input longint whole, input int frac);
  import "DPI-C" function void nen_model_epoch_skew(input chandle h, input int known, input longint skew);
  import "DPI-C" function chandle nen_model_epoch_clock_new();
  import "DPI-C" function void nen_model_epoch_clock_free(input chandle clock);
  import "DPI-C" function void nen_model_epoch_clock_step(input chandle clock, input int commit);
  import "DPI-C" function void nen_model_epoch_open(input chandle h, input chandle clock);
  import "DPI-C" function int nen_model_epoch_entry_strobe(input chandle h, input chandle clock, input int band,
                                                           input int number, input int damaged,
                                                           input longint whole, input int frac);
  import "DPI-C" function int nen_model_epoch_skew_strobe(input chandle h, input chandle clock, input int number,
                                                          input longint skew);
  import "DPI-C" function int nen_model_epoch_final_kind(input chandle h, input int channel);
  import "DPI-C" function longint nen_model_epoch_word(input chandle h, input int record, input int word);

endpackage
