package nen_model_lock_dpi;

  import "DPI-C" function chandle nen_model_lock_new();
  import "DPI-C" function void nen_model_lock_reset(input chandle h);
  import "DPI-C" function void nen_model_lock_set(
    input chandle h,
    input int cn0_threshold,
    input int pli_threshold,
    input int sync_minimum,
    input int sync_margin,
    input int slip_shift,
    input int record_bits
  );
  import "DPI-C" function void nen_model_lock_channel(
    input chandle h,
    input int channel,
    input int bit_period,
    input int window_log2
  );
  import "DPI-C" function int nen_model_lock_dump(
    input chandle h,
    input int channel,
    input int generation,
    input longint index,
    input int code_epoch,
    input int flags,
    input int prompt_i,
    input int prompt_q,
    input int noise_i,
    input int noise_q,
    output int pli,
    output longint word0,
    output longint word1,
    output longint word2,
    output longint word3
  );
  import "DPI-C" function longint nen_model_lock_register(
    input chandle h,
    input int offset
  );
  import "DPI-C" function void nen_model_lock_write(
    input chandle h,
    input int offset,
    input int data
  );

endpackage
