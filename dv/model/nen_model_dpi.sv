package nen_model_dpi;

  import nen_pkg::*;

  // CODE RAM AND CODES
  import "DPI-C" function void nen_model_code_ram_write(input int addr, input longint data);
  import "DPI-C" function longint nen_model_code_ram_read(input int addr);
  import "DPI-C" function int nen_model_code_chip(
    input int source, input int g1_feedback, input int g1_output, input int g1_init, input int g1_restart,
    input int g2_feedback, input int g2_output, input int g2_init, input int g2_restart, input int length,
    input int memory_base, input int secondary_base, input int secondary_length, input int secondary, input int j);

  import "DPI-C" function void nen_model_code_state_at(
    input int source, input int g1_feedback, input int g1_output, input int g1_init, input int g1_restart,
    input int g2_feedback, input int g2_output, input int g2_init, input int g2_restart, input int length,
    input int secondary_length, input int chip, input int secondary_index, output int g1_state,
    output int g2_state, output int g1_count, output int g2_count, output int chip_out, output int secondary_out);

  // CHANNELS
  import "DPI-C" function chandle nen_model_chan_new(input int channel);
  import "DPI-C" function int nen_model_chan_start(
    input chandle h, input int source, input int g1_feedback, input int g1_output, input int g1_init,
    input int g1_restart, input int g2_feedback, input int g2_output, input int g2_init, input int g2_restart,
    input int length, input int memory_base, input int secondary_base, input int secondary_length,
    input int subcarrier, input int tap0, input int tap1, input int tap2, input int tap3, input int tap4,
    input int tap5, input int mode, input int int_periods, input int first_dump_epoch, input int carr_step,
    input int carr_phase, input longint code_step, input longint code_frac, input int code_chip,
    input int secondary_index, input longint start_block);
  import "DPI-C" function void nen_model_chan_stop(input chandle h);
  import "DPI-C" function void nen_model_chan_set_generation(input chandle h, input int generation);
  import "DPI-C" function int nen_model_cmd_check(
    input chandle h, input longint index, input int set_carr_step, input int carr_step, input int set_code_step,
    input longint code_step, input int carr_adjust, input longint code_adjust, input int set_mode, input int mode);
  import "DPI-C" function int nen_model_chan_command(
    input chandle h, input longint index, input int set_carr_step, input int carr_step, input int set_code_step,
    input longint code_step, input int carr_adjust, input longint code_adjust, input int set_mode, input int mode,
    input int tag);
  import "DPI-C" function void nen_model_chan_halt(input chandle h, input int reason);
  import "DPI-C" function int nen_model_chan_stop_kind(input chandle h);
  import "DPI-C" function void nen_model_chan_commit_update(input chandle h, input int tap0, input int tap1,
                                                            input int tap2, input int tap3, input int tap4,
                                                            input int tap5, input int int_periods);
  import "DPI-C" function int nen_model_chan_window(input chandle h);
  import "DPI-C" function int nen_model_outcome_pop(input chandle h, output int tag, output int status,
                                                    output longint index);
  import "DPI-C" function longint nen_model_chan_epoch_sample(input chandle h, input int epoch,
                                                              input longint limit);
  import "DPI-C" function int nen_model_chan_epoch(input chandle h, input longint index, input int number);
  import "DPI-C" function int nen_model_chan_update(input chandle h, input int generation, input int carr_correction,
                                                    input longint code_correction);
  import "DPI-C" function int nen_model_chan_run(input chandle h, input chandle ring, input longint end_index);
  import "DPI-C" function int nen_model_dump_pop(input chandle h);
  import "DPI-C" function longint nen_model_dump_field(input chandle h, input int field);
  import "DPI-C" function int nen_model_latch_pop(input chandle h);
  import "DPI-C" function longint nen_model_latch_field(input chandle h, input int field);
  import "DPI-C" function longint nen_model_state_field(input chandle h, input int field);
  import "DPI-C" function longint nen_model_state_acc(input chandle h, input int tap, input int rail);

  // RING
  import "DPI-C" function chandle nen_model_ring_new();
  import "DPI-C" function void nen_model_ring_write(input chandle ring, input longint index, input byte unsigned sample);
  import "DPI-C" function void nen_model_ring_flags(input chandle ring, input longint block, input int gap,
                                                    input int overflow, input int overrun, input int blanked,
                                                    input int band_gen);

  // FRONT END
  import "DPI-C" function chandle nen_model_fe_new();
  import "DPI-C" function void nen_model_fe_reset(input chandle h, input int band_reset);
  import "DPI-C" function void nen_model_fe_commit(
    input chandle h, input int dc_enable, input int dc_shift, input int blank_enable, input int blank_threshold,
    input int blank_hold, input int notch0_enable, input int notch0_pole, input int notch0_step,
    input int notch1_enable, input int notch1_pole, input int notch1_step, input int gain, input int agc_window);
  import "DPI-C" function int nen_model_fe_entry(input chandle h, input longint index, input int valid, input int i,
                                                 input int q);
  import "DPI-C" function int nen_model_fe_pop(input chandle h, output longint index, output byte unsigned sample,
                                               output int flags);
  import "DPI-C" function longint nen_model_fe_status(input chandle h, input int field);
  import "DPI-C" function int nen_model_fe_feed(input chandle h, input chandle ring, input longint index,
                                                input int valid, input int i, input int q);

  // LOOP ENGINE
  import "DPI-C" function chandle nen_model_loop_new();
  import "DPI-C" function void nen_model_loop_commit(input chandle h, input int channel, input int generation);
  import "DPI-C" function void nen_model_loop_coef(input chandle h, input int channel, input int fll_four_quadrant,
                                                   input int pll_prop, input int pll_vel, input int pll_acc,
                                                   input int fll_vel, input int fll_acc, input int dll_prop,
                                                   input int dll_vel, input int code_aid);
  import "DPI-C" function int nen_model_loop_dump(input chandle h, input int channel, input int generation,
                                                  input int mode, input int valid, input int ie, input int qe,
                                                  input int ip, input int qp, input int il, input int ql,
                                                  output int carr_correction, output longint code_correction);

  // STATE FIELDS
  localparam int StateN = 0;
  localparam int StateP = 1;
  localparam int StateW = 2;
  localparam int StateBc = 3;
  localparam int StateCc = 4;
  localparam int StateF = 5;
  localparam int StateK = 6;
  localparam int StateE = 7;
  localparam int StateX = 8;
  localparam int StateBk = 9;
  localparam int StateCk = 10;
  localparam int StateD = 11;
  localparam int StateN_periods = 12;
  localparam int StateDumpCount = 13;
  localparam int StateMode = 14;
  localparam int StateWaiting = 15;
  localparam int StateEnabled = 16;
  localparam int StateGeneration = 17;

  localparam int RunDone = 0;
  localparam int RunWait = 1;
  localparam int RunIdle = 2;

  // STRUCT WRAPPERS
  function automatic int model_chan_start(chandle h, chan_cfg_t cfg);
    return nen_model_chan_start(
        h, int'(cfg.code.source), int'(cfg.code.g1_feedback), int'(cfg.code.g1_output), int'(cfg.code.g1_init),
        int'(cfg.code.g1_restart), int'(cfg.code.g2_feedback), int'(cfg.code.g2_output), int'(cfg.code.g2_init),
        int'(cfg.code.g2_restart), int'(cfg.code.length), int'(cfg.code.memory_base), int'(cfg.code.secondary_base),
        int'(cfg.code.secondary_length), int'(cfg.code.subcarrier), int'(cfg.tap_offset[0]),
        int'(cfg.tap_offset[1]), int'(cfg.tap_offset[2]), int'(cfg.tap_offset[3]), int'(cfg.tap_offset[4]),
        int'(cfg.tap_offset[5]), int'(cfg.mode), int'(cfg.int_periods), int'(cfg.first_dump_epoch),
        int'(cfg.carr_step), int'(cfg.carr_phase), longint'(cfg.code_step), longint'(cfg.code_frac),
        int'(cfg.code_chip), int'(cfg.secondary_index), longint'(cfg.start_block));
  endfunction

  function automatic int model_code_chip(code_cfg_t code, bit secondary, int j);
    return nen_model_code_chip(
        int'(code.source), int'(code.g1_feedback), int'(code.g1_output), int'(code.g1_init), int'(code.g1_restart),
        int'(code.g2_feedback), int'(code.g2_output), int'(code.g2_init), int'(code.g2_restart), int'(code.length),
        int'(code.memory_base), int'(code.secondary_base), int'(code.secondary_length), int'(secondary), j);
  endfunction

  // Generator state for a channel start: the chip at position chip, which lies in an earlier period when
  // negative (two periods back for a code shorter than WindowBehind).
  function automatic code_gen_state_t model_code_state_at(code_cfg_t code, int chip, int secondary_index);
    code_gen_state_t st;
    int g1s, g2s, g1c, g2c, c, x;
    int length = int'(code.length);
    int sl = int'(code.secondary_length);
    while (chip < 0 && length > 0) begin
      chip += length;
      if (sl != 0) secondary_index = (secondary_index + sl - 1) % sl;
    end
    nen_model_code_state_at(int'(code.source), int'(code.g1_feedback), int'(code.g1_output), int'(code.g1_init),
                            int'(code.g1_restart), int'(code.g2_feedback), int'(code.g2_output),
                            int'(code.g2_init), int'(code.g2_restart), length, sl, chip, secondary_index, g1s, g2s,
                            g1c, g2c, c, x);
    st.g1_state = LfsrWidth'(g1s);
    st.g2_state = LfsrWidth'(g2s);
    st.g1_count = CodeChipWidth'(g1c);
    st.g2_count = CodeChipWidth'(g2c);
    st.chip = CodeChipWidth'(c);
    st.secondary_index = CodeChipWidth'(x);
    return st;
  endfunction

  // Start state of a channel, the generator before the chip WindowBehind chips behind the start chip. The position
  // is formed as a signed int, because WindowBehind is unsigned and the difference would wrap to a large number.
  function automatic code_gen_state_t model_start_state(chan_cfg_t cfg);
    int position = int'(cfg.code_chip) - int'(WindowBehind);
    return model_code_state_at(cfg.code, position, int'(cfg.secondary_index));
  endfunction

  function automatic int model_cmd_check(chandle h, nco_cmd_t c);
    return nen_model_cmd_check(h, longint'(c.index), int'(c.set_carr_step), int'(c.carr_step),
                               int'(c.set_code_step), longint'(c.code_step), int'(c.carr_adjust),
                               longint'(c.code_adjust), int'(c.set_mode), int'(c.mode));
  endfunction

  function automatic int model_command(chandle h, nco_cmd_t c);
    return nen_model_chan_command(h, longint'(c.index), int'(c.set_carr_step), int'(c.carr_step),
                                  int'(c.set_code_step), longint'(c.code_step), int'(c.carr_adjust),
                                  longint'(c.code_adjust), int'(c.set_mode), int'(c.mode), int'(c.tag));
  endfunction

  function automatic void model_commit_update(chandle h, chan_cfg_t cfg);
    nen_model_chan_commit_update(h, int'(cfg.tap_offset[0]), int'(cfg.tap_offset[1]), int'(cfg.tap_offset[2]),
                                 int'(cfg.tap_offset[3]), int'(cfg.tap_offset[4]), int'(cfg.tap_offset[5]),
                                 int'(cfg.int_periods));
  endfunction

  function automatic bit model_dump_pop(chandle h, output dump_t d);
    d = '0;
    if (nen_model_dump_pop(h) == 0) return 1'b0;
    d.channel = channel_t'(nen_model_dump_field(h, 0));
    d.generation = channel_gen_t'(nen_model_dump_field(h, 1));
    d.mode = chan_mode_e'(nen_model_dump_field(h, 2));
    d.index = sample_index_t'(nen_model_dump_field(h, 3));
    d.code_epoch = CodeEpochWidth'(nen_model_dump_field(h, 4));
    d.dump_count = DumpCountWidth'(nen_model_dump_field(h, 5));
    d.flags.valid = nen_model_dump_field(h, 6) != 0;
    d.flags.gap = nen_model_dump_field(h, 7) != 0;
    d.flags.overflow = nen_model_dump_field(h, 8) != 0;
    d.flags.overrun = nen_model_dump_field(h, 9) != 0;
    d.flags.blanked = nen_model_dump_field(h, 10) != 0;
    d.flags.band_gen = band_gen_t'(nen_model_dump_field(h, 11));
    for (int t = 0; t < Taps; t++) begin
      d.acc[t].i = acc_t'(nen_model_dump_field(h, 12 + 2 * t));
      d.acc[t].q = acc_t'(nen_model_dump_field(h, 13 + 2 * t));
    end
    return 1'b1;
  endfunction

  function automatic bit model_latch_pop(chandle h, output epoch_latch_t l);
    l = '0;
    if (nen_model_latch_pop(h) == 0) return 1'b0;
    l.channel = channel_t'(nen_model_latch_field(h, 0));
    l.kind = latch_kind_e'(nen_model_latch_field(h, 1));
    l.epoch = 32'(nen_model_latch_field(h, 2));
    l.index = sample_index_t'(nen_model_latch_field(h, 3));
    l.code_frac = CodeFracWidth'(nen_model_latch_field(h, 4));
    l.code_chip = CodeChipWidth'(nen_model_latch_field(h, 5));
    l.code_epoch = CodeEpochWidth'(nen_model_latch_field(h, 6));
    l.carr_phase = CarrPhaseWidth'(nen_model_latch_field(h, 7));
    l.carr_whole = CarrWholeWidth'(nen_model_latch_field(h, 8));
    l.dump_count = DumpCountWidth'(nen_model_latch_field(h, 9));
    l.flags.valid = nen_model_latch_field(h, 10) != 0;
    l.flags.gap = nen_model_latch_field(h, 11) != 0;
    l.flags.overflow = nen_model_latch_field(h, 12) != 0;
    l.flags.overrun = nen_model_latch_field(h, 13) != 0;
    l.flags.blanked = nen_model_latch_field(h, 14) != 0;
    l.flags.band_gen = band_gen_t'(nen_model_latch_field(h, 15));
    return 1'b1;
  endfunction

  function automatic void model_fe_commit(chandle h, fe_cfg_t c);
    nen_model_fe_commit(h, int'(c.dc_enable), int'(c.dc_shift), int'(c.blank_enable), int'(c.blank_threshold),
                        int'(c.blank_hold), int'(c.notch[0].enable), int'(c.notch[0].pole_shift),
                        int'(c.notch[0].step_shift), int'(c.notch[1].enable), int'(c.notch[1].pole_shift),
                        int'(c.notch[1].step_shift), int'(c.gain), int'(c.agc_window));
  endfunction

  function automatic int gain_word(loop_gain_t g);
    return int'({10'b0, g.shift, 16'(unsigned'(g.mant))});
  endfunction

  function automatic void model_loop_coef(chandle h, int channel, loop_coef_t c);
    nen_model_loop_coef(h, channel, int'(c.fll_four_quadrant), gain_word(c.pll_prop), gain_word(c.pll_vel),
                        gain_word(c.pll_acc), gain_word(c.fll_vel), gain_word(c.fll_acc), gain_word(c.dll_prop),
                        gain_word(c.dll_vel), gain_word(c.code_aid));
  endfunction

  // returns 1 with an update, 0 for a vector dump, -1 for a stale dump
  function automatic int model_loop_dump(chandle h, dump_t d, output loop_update_t u);
    int     carr;
    longint code;
    int     r;
    r = nen_model_loop_dump(h, int'(d.channel), int'(d.generation), int'(d.mode), int'(d.flags.valid),
                            int'(d.acc[TapEarly].i), int'(d.acc[TapEarly].q), int'(d.acc[TapPrompt].i),
                            int'(d.acc[TapPrompt].q), int'(d.acc[TapLate].i), int'(d.acc[TapLate].q), carr, code);
    u = '0;
    u.channel = d.channel;
    u.generation = d.generation;
    u.carr_correction = carr;
    u.code_correction = CodeFracWidth'(code);
    return r;
  endfunction

endpackage
