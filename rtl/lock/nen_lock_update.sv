// Next state of one channel for one dump, the single stage of the read-modify-write loop.
module nen_lock_update
  import nen_pkg::*;
(
    input  lock_term_t   term_i,
    input  lock_state_t  state_i,
    input  logic         known_i,       // state_i holds a track of this channel
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_cfg_t    cfg_i,         // bit sync settings only
    /* verilator lint_on UNUSEDSIGNAL */
    output lock_state_t  state_o,
    output logic         restart_o,
    output logic         window_end_o,
    output lock_window_t window_o,
    output logic         sync_o,
    output logic         slip_o,
    output logic         record_o,
    output lock_bits_t   record_data_o
);

  localparam lock_rec_flags_t FlagsFresh = '{valid: 1'b1, default: 1'b0};

  function automatic lock_sum_t add_term(lock_sum_t sum, logic [63:0] term);
    lock_sum_t result;
    logic [32:0] low;
    low = {1'b0, sum.low} + {1'b0, term[31:0]};
    result.low = low[31:0];
    result.carry = low[32];
    result.high = sum.high + term[63:32] + 32'(sum.carry);
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the band generation goes into the record on its own
  function automatic lock_rec_flags_t merge_flags(lock_rec_flags_t flags, dump_flags_t dump);
    lock_rec_flags_t result;
    result.valid = flags.valid && dump.valid;
    result.gap = flags.gap || dump.gap;
    result.overflow = flags.overflow || dump.overflow;
    result.overrun = flags.overrun || dump.overrun;
    result.blanked = flags.blanked || dump.blanked;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic restart;
  lock_phase_t period;
  lock_phase_t phase;
  logic [LockCountWidth-1:0] window_last;
  logic window_end;
  lock_sum_t prompt_sum;
  lock_sum_t noise_sum;
  logic flip;
  logic count_bin;
  lock_bin_t bin_value;
  lock_phase_t leader;
  lock_bin_t leader_count;
  lock_bin_t runner_count;
  logic declare;
  logic close;
  logic signed [31:0] bit_total;
  logic [LockRecordBits-1:0] bits_with;
  logic [LockBitCountWidth-1:0] count_with;
  lock_rec_flags_t flags_with;
  logic full;
  lock_sum_t narrow_sum;

  // PHASE AND RESTART
  assign restart = !known_i || (state_i.generation != term_i.generation);
  assign period = term_i.cfg.bit_period;
  assign phase = ({1'b0, state_i.phase} + 1'b1 >= {1'b0, period}) ? '0 : state_i.phase + 1'b1;
  assign flip = (term_i.negative != state_i.last_negative);

  // WINDOW
  assign window_last = LockCountWidth'((1 << term_i.cfg.window) - 1);
  assign window_end = !restart && (state_i.window_count >= window_last);
  assign prompt_sum = add_term(state_i.sum_prompt, term_i.prompt_term);
  assign noise_sum = add_term(state_i.sum_noise, term_i.noise_term);
  assign narrow_sum = add_term(state_i.sum_narrow, term_i.narrow_term);

  // HISTOGRAM
  // The leader and runner-up counts follow each increment, so no search over the histogram is needed.
  assign count_bin = !restart && (period != '0) && !state_i.synced && flip &&
      (phase < lock_phase_t'(LockBins)) && (state_i.histogram[phase] != '1);
  assign bin_value = state_i.histogram[phase] + 1'b1;

  always_comb begin
    leader = state_i.leader;
    leader_count = state_i.leader_count;
    runner_count = state_i.runner_count;
    if (count_bin) begin
      if (phase == state_i.leader) begin
        leader_count = bin_value;
      end else if (bin_value > state_i.leader_count) begin
        runner_count = state_i.leader_count;
        leader = phase;
        leader_count = bin_value;
      end else if (bin_value > state_i.runner_count) begin
        runner_count = bin_value;
      end
    end
  end

  assign declare = count_bin && (leader_count >= cfg_i.sync_minimum) &&
      ({1'b0, leader_count} >= {1'b0, runner_count} + {1'b0, cfg_i.sync_margin});

  // BIT EXTRACTION
  assign close = !restart && state_i.synced && (period != '0) && (phase == state_i.close_phase);
  assign bit_total = state_i.bit_sum + 32'(term_i.bit_term);
  assign bits_with = state_i.bits | (LockRecordBits'(bit_total[31]) << state_i.bit_count);
  assign count_with = state_i.bit_count + 1'b1;
  assign flags_with = merge_flags(state_i.rec_flags, term_i.flags);
  assign full = close && state_i.bit_open && (count_with >= cfg_i.record_bits);

  // NEXT STATE
  always_comb begin
    state_o = state_i;
    state_o.last_negative = term_i.negative;
    state_o.last_dominant = term_i.dominant;
    if (restart) begin
      state_o = '0;
      state_o.generation = term_i.generation;
      state_o.window_start = term_i.index[31:0];
      state_o.last_negative = term_i.negative;
      state_o.last_dominant = term_i.dominant;
      state_o.rec_flags = FlagsFresh;
    end else begin
      state_o.phase = phase;

      if (window_end) begin
        state_o.window_count = '0;
        state_o.window_start = term_i.index[31:0];
        state_o.sum_prompt = '0;
        state_o.sum_noise = '0;
        state_o.sum_narrow = '0;
      end else begin
        state_o.window_count = state_i.window_count + 1'b1;
        state_o.sum_prompt = prompt_sum;
        state_o.sum_noise = noise_sum;
        state_o.sum_narrow = narrow_sum;
      end

      if (count_bin) begin
        state_o.histogram[phase] = bin_value;
        state_o.leader = leader;
        state_o.leader_count = leader_count;
        state_o.runner_count = runner_count;
      end
      if (declare) begin
        state_o.synced = 1'b1;
        state_o.bit_phase = leader;
        state_o.close_phase = (leader == '0) ? period - 1'b1 : leader - 1'b1;
      end

      if (close) begin
        state_o.bit_open = 1'b1;
        state_o.bit_sum  = '0;
        if (state_i.bit_open && !full) begin
          state_o.bits = bits_with;
          state_o.bit_count = count_with;
          state_o.rec_flags = flags_with;
        end else begin
          state_o.bits = '0;
          state_o.bit_count = '0;
          state_o.first_edge = term_i.index;
          state_o.first_epoch = term_i.code_epoch;
          state_o.rec_flags = FlagsFresh;
        end
      end else if (state_i.bit_open) begin
        state_o.bit_sum   = bit_total;
        state_o.rec_flags = flags_with;
      end
    end
  end

  // OUTPUTS
  assign restart_o = restart;
  assign window_end_o = window_end;
  assign window_o = '{
          prompt: prompt_sum,
          noise: noise_sum,
          narrow: narrow_sum,
          span: term_i.index[31:0] - state_i.window_start,
          window: term_i.cfg.window
      };
  assign sync_o = declare;
  assign slip_o = !restart && state_i.synced && (period != '0) && (phase != state_i.bit_phase) &&
      flip && term_i.dominant && state_i.last_dominant;
  assign record_o = full;
  assign record_data_o = '{
          channel: term_i.channel,
          generation: term_i.generation,
          flags: flags_with,
          band_gen: term_i.flags.band_gen,
          first_edge: state_i.first_edge,
          first_epoch: state_i.first_epoch,
          bits: bits_with,
          count: count_with,
          bit_period: period
      };

endmodule
