// Per-sample reference of one lane channel, written from the lane and code chapters.
package lane_ref_pkg;
  import nen_pkg::*;

  localparam int BlockSamples = 512;

  // SHARED SOURCES
  // The ring and the memory-code RAM are deterministic functions, so the testbench models and this reference
  // see the same samples and words without sharing storage.
  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] x = value + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic sample_t ring_sample(longint unsigned n);
    logic [63:0] h = mix(n);
    sample_t s;
    s.i = h[3:0];
    s.q = h[7:4];
    return s;
  endfunction

  function automatic logic [63:0] code_word(int addr);
    return mix(64'(addr) ^ 64'h5555_0000_0000_0000);
  endfunction

  class ring_cfg;
    static longint       gap_block     = -1;  // block with the gap flag
    static longint       blanked_block = -1;
    static longint       overrun_block = -1;
    static logic   [7:0] band_gen      = 8'd3;
    static function block_flags_t flags(longint unsigned block);
      block_flags_t f = '0;
      f.gap = (longint'(block) == gap_block);
      f.blanked = (longint'(block) == blanked_block);
      f.overrun = (longint'(block) == overrun_block);
      f.band_gen = band_gen;
      return f;
    endfunction
  endclass

  // LOOP UPDATE VALUES
  function automatic logic signed [31:0] update_carr(int ch, int gen, int count);
    logic [63:0] h = mix((64'(ch) << 40) ^ (64'(gen) << 32) ^ 64'(count));
    logic signed [31:0] v = signed'(32'(h[21:0]));
    return v - 32'sd2097152;
  endfunction

  function automatic logic signed [47:0] update_code(int ch, int gen, int count);
    logic [63:0] h = mix((64'(ch) << 40) ^ (64'(gen) << 32) ^ 64'(count) ^ 64'hABCDEF);
    logic signed [47:0] v = signed'(48'(h[31:0]));
    return v - 48'sd2147483648;
  endfunction

  // CODE
  class code_model;
    code_cfg_t cfg;
    int length;
    bit primary[];
    bit secondary[];
    code_gen_state_t state_at[];  // generator state producing chip j
    static longint far_chips = 0;  // chips read two or more periods away
    static longint far_starts = 0;  // start states two or more periods back

    static function bit parity(int value);
      bit p = 0;
      for (int i = 0; i < LfsrWidth; i++) p ^= value[i];
      return p;
    endfunction

    function new(code_cfg_t c);
      int g1 = int'(c.g1_init);
      int g2 = int'(c.g2_init);
      int c1 = 0;
      int c2 = 0;
      cfg = c;
      length = int'(c.length);
      primary = new[length];
      state_at = new[length];
      for (int j = 0; j < length; j++) begin
        state_at[j] = '0;
        state_at[j].g1_state = LfsrWidth'(g1);
        state_at[j].g2_state = LfsrWidth'(g2);
        state_at[j].g1_count = CodeChipWidth'(c1);
        state_at[j].g2_count = CodeChipWidth'(c2);
        state_at[j].chip = CodeChipWidth'(j);
        if (c.source == CodeLfsr) begin
          primary[j] = parity(g1 & int'(c.g1_output)) ^ parity(g2 & int'(c.g2_output));
          g1 = ((g1 << 1) | parity(g1 & int'(c.g1_feedback))) & ((1 << LfsrWidth) - 1);
          g2 = ((g2 << 1) | parity(g2 & int'(c.g2_feedback))) & ((1 << LfsrWidth) - 1);
          c1++;
          c2++;
          if (c.g1_restart != 0 && c1 == int'(c.g1_restart)) begin
            g1 = int'(c.g1_init);
            c1 = 0;
          end
          if (c.g2_restart != 0 && c2 == int'(c.g2_restart)) begin
            g2 = int'(c.g2_init);
            c2 = 0;
          end
        end else begin
          int bit_index = j;
          primary[j] = code_word(int'(c.memory_base) + bit_index / 64) [bit_index%64];
        end
      end
      secondary = new[(c.secondary_length == 0) ? 1 : int'(c.secondary_length)];
      foreach (secondary[x]) begin
        secondary[x] = (c.secondary_length == 0) ? 1'b0 :
            code_word(int'(c.secondary_base) + x / 64) [x%64];
      end
    endfunction

    function int slength();
      return (cfg.secondary_length == 0) ? 1 : int'(cfg.secondary_length);
    endfunction

    // chip at position pos of the period with secondary index x, one secondary step per period crossed
    function bit chip(int pos, int x);
      int sl = slength();
      if (pos < -length || pos >= 2 * length) far_chips++;
      while (pos < 0) begin
        pos += length;
        x = (x + sl - 1) % sl;
      end
      while (pos >= length) begin
        pos -= length;
        x = (x + 1) % sl;
      end
      return primary[pos] ^ secondary[x];
    endfunction

    // generator state for the chip at position k - WindowBehind of period x
    function code_gen_state_t start_state(int k, int x);
      int pos = k - int'(WindowBehind);
      int sx = x;
      code_gen_state_t s;
      if (pos < -length) far_starts++;
      while (pos < 0) begin
        pos += length;
        sx = (sx + slength() - 1) % slength();
      end
      s = state_at[pos];
      s.secondary_index = (cfg.secondary_length == 0) ? '0 : CodeChipWidth'(sx);
      return s;
    endfunction
  endclass

  // COMMANDS
  typedef enum int {
    ExpectApplied,  // applied, or rejected by the window rule as the reference decides
    ExpectLate,
    ExpectFlushed,
    ExpectStopped,
    ExpectBadChannel,
    ExpectRange
  } expect_e;

  typedef struct {
    nco_cmd_t cmd;
    expect_e  expect_kind;
  } ref_cmd_t;

  // CHANNEL
  class chan_model;
    int ch;
    int gen;
    code_model code;
    chan_cfg_t cfg;
    longint first_sample;

    logic [31:0] p;
    logic signed [31:0] w;
    logic signed [31:0] bc;
    logic signed [31:0] cc;
    logic [47:0] f;
    int k;
    logic [31:0] e;
    int x;
    logic [47:0] bk;
    logic signed [47:0] ck;
    logic [31:0] d;
    int n_periods;
    logic signed [31:0] acc_i[Taps];
    logic signed [31:0] acc_q[Taps];
    block_flags_t g;
    logic [31:0] dump_count;
    chan_mode_e mode;
    int pointer;

    ref_cmd_t cmds[$];
    dump_t dumps[$];
    cmd_status_t statuses[$];
    longint epoch_index;
    logic [31:0] epoch_number;
    epoch_latch_t latches[$];
    longint dump_samples[$];
    longint epoch_samples[$];  // samples that start a primary period
    int commit_dump;  // an update commit while waiting after this dump
    tap_offset_t commit_taps[Taps];
    int commit_periods;
    bit truncated;  // the track was cut short, its remaining dumps are not expected

    function new(int channel, int generation, chan_cfg_t c);
      ch = channel;
      gen = generation;
      cfg = c;
      code = new(c.code);
      first_sample = longint'(c.start_block) * BlockSamples;
      p = c.carr_phase;
      w = 0;
      bc = c.carr_step;
      cc = 0;
      f = c.code_frac;
      k = int'(c.code_chip);
      e = 0;
      x = int'(c.secondary_index);
      bk = c.code_step;
      ck = 0;
      d = c.first_dump_epoch;
      n_periods = int'(c.int_periods);
      foreach (acc_i[t]) begin
        acc_i[t] = 0;
        acc_q[t] = 0;
      end
      g = '0;
      dump_count = 0;
      mode = c.mode;
      pointer = int'(WindowBehind);
      epoch_index = -1;
      epoch_number = 0;
      commit_dump = -1;
      commit_periods = 1;
      truncated = 0;
    endfunction

    function chan_cfg_t start_cfg();
      chan_cfg_t c = cfg;
      c.code_state = code.start_state(int'(cfg.code_chip), int'(cfg.secondary_index));
      return c;
    endfunction

    function void add_command(nco_cmd_t cmd, expect_e kind);
      ref_cmd_t r;
      r.cmd = cmd;
      r.expect_kind = kind;
      cmds.push_back(r);
    endfunction

    function cmd_status_t status_of(nco_cmd_t cmd, cmd_status_e st);
      cmd_status_t s;
      s.tag = cmd.tag;
      s.channel = cmd.channel;
      s.status = st;
      s.index = cmd.index;
      return s;
    endfunction

    function logic signed [31:0] carr_step();
      return bc + cc;
    endfunction

    function logic [47:0] code_step();
      logic signed [49:0] sum = 50'(bk) + 50'(ck);
      if (sum < 0) return '0;
      if (sum > 50'((64'd1 << 46) - 1)) return 48'((64'd1 << 46) - 1);
      return sum[47:0];
    endfunction

    function void wrap_chip_forward();
      k = 0;
      e = e + 1;
      x = (x + 1) % code.slength();
    endfunction

    function void apply_command(nco_cmd_t cmd);
      logic signed [51:0] v;
      logic signed [33:0] t;
      int move;
      v = 52'({1'b0, f}) + 52'(cmd.code_adjust);
      move = int'(v >>> 48);
      if (pointer + move < int'(WindowLowest)) begin
        statuses.push_back(status_of(cmd, CmdAdjustRange));
        return;
      end
      statuses.push_back(status_of(cmd, CmdApplied));
      pointer += move;
      if (cmd.set_carr_step) bc = cmd.carr_step;
      if (cmd.set_code_step) bk = cmd.code_step;
      t = 34'({2'b00, p}) + 34'(cmd.carr_adjust);
      p = t[31:0];
      w = w + 32'(t >>> 32);
      f = v[47:0];
      k = k + move;
      if (k >= code.length) begin
        k -= code.length;
        e = e + 1;
        x = (x + 1) % code.slength();
      end else if (k < 0) begin
        k += code.length;
        e = e - 1;
        x = (x + code.slength() - 1) % code.slength();
      end
      if (cmd.set_mode) mode = cmd.mode;
      if (!(mode inside {ModeScalar, ModeHybrid})) cc = 0;
      if (mode != ModeScalar) ck = 0;
    endfunction

    function dump_flags_t to_dump_flags(block_flags_t flags);
      dump_flags_t r;
      r.valid = !(flags.gap || flags.overflow || flags.overrun);
      r.gap = flags.gap;
      r.overflow = flags.overflow;
      r.overrun = flags.overrun;
      r.blanked = flags.blanked;
      r.band_gen = flags.band_gen;
      return r;
    endfunction

    function block_flags_t merge(block_flags_t a, block_flags_t b);
      block_flags_t r;
      r.gap = a.gap | b.gap;
      r.overflow = a.overflow | b.overflow;
      r.overrun = a.overrun | b.overrun;
      r.blanked = a.blanked | b.blanked;
      r.band_gen = b.band_gen;
      return r;
    endfunction

    // Runs the channel from its first sample up to, not including, sample stop.
    function void run(longint stop);
      int next_cmd = 0;
      cmds.sort(c) with (c.cmd.index);
      while (next_cmd < cmds.size() && cmds[next_cmd].expect_kind != ExpectApplied) begin
        statuses.push_back(status_of(cmds[next_cmd].cmd, expect_status(cmds[next_cmd].expect_kind)
                           ));
        next_cmd++;
      end
      for (longint n = first_sample; n < stop; n++) begin
        block_flags_t bf = ring_cfg::flags(longint'(n / BlockSamples));
        sample_t s = ring_sample(n);

        // step 1
        if (next_cmd < cmds.size() && longint'(cmds[next_cmd].cmd.index) == n) begin
          apply_command(cmds[next_cmd].cmd);
          next_cmd++;
          while (next_cmd < cmds.size() && cmds[next_cmd].expect_kind != ExpectApplied) begin
            statuses.push_back(status_of(
                               cmds[next_cmd].cmd, expect_status(cmds[next_cmd].expect_kind)));
            next_cmd++;
          end
        end

        // step 2
        if (signed'(e - d) >= 0) begin
          dump_t dr;
          dump_count = dump_count + 1;
          dr.channel = channel_t'(ch);
          dr.generation = channel_gen_t'(gen);
          dr.mode = mode;
          dr.index = n;
          dr.code_epoch = e;
          dr.dump_count = dump_count;
          dr.flags = to_dump_flags(g);
          for (int t = 0; t < Taps; t++) begin
            dr.acc[t].i = acc_i[t];
            dr.acc[t].q = acc_q[t];
            acc_i[t] = 0;
            acc_q[t] = 0;
          end
          dumps.push_back(dr);
          dump_samples.push_back(n);
          g = '0;
          d = d + 32'(n_periods);
          if (mode inside {ModeScalar, ModeHybrid}) begin
            pointer = (pointer < 6) ? pointer : 6;
            if (int'(dump_count) == commit_dump) begin
              // the commit ends the wait: no loop correction, new taps and periods from here on
              gen++;
              foreach (commit_taps[t]) cfg.tap_offset[t] = commit_taps[t];
              n_periods = commit_periods;
            end else begin
              cc = update_carr(ch, gen, int'(dump_count));
              if (mode == ModeScalar) ck = update_code(ch, gen, int'(dump_count));
            end
          end
        end

        // step 3
        if (n == epoch_index) begin
          epoch_latch_t l;
          l.channel = channel_t'(ch);
          l.kind = LatchPresent;
          l.generation = channel_gen_t'(gen);
          l.mode = mode;
          l.epoch = epoch_number;
          l.index = n;
          l.code_frac = f;
          l.code_chip = CodeChipWidth'(k);
          l.code_epoch = e;
          l.carr_phase = p;
          l.carr_whole = w;
          l.dump_count = dump_count;
          l.flags = to_dump_flags(merge(g, bf));
          latches.push_back(l);
        end

        // step 4
        begin
          int kk = int'(p[31:26]);
          int cs = table_cos(kk);
          int sn = table_sin(kk);
          int wi = int'(s.i) * cs + int'(s.q) * sn;
          int wq = int'(s.q) * cs - int'(s.i) * sn;
          for (int t = 0; t < Taps; t++) begin
            int pos = int'(f[47:42]) + int'(cfg.tap_offset[t]);
            int dd = pos >>> 6;
            int slot = (pos & 63) >> 2;
            bit b = code.chip(k + dd, x);
            bit inv = b ^ cfg.code.subcarrier[slot];
            acc_i[t] = acc_i[t] + (inv ? -wi : wi);
            acc_q[t] = acc_q[t] + (inv ? -wq : wq);
          end
          g = merge(g, bf);
        end

        // step 5
        begin
          logic signed [33:0] t = 34'({2'b00, p}) + 34'(carr_step());
          logic [48:0] u = {1'b0, f} + {1'b0, code_step()};
          p = t[31:0];
          w = w + 32'(t >>> 32);
          f = u[47:0];
          if (u[48]) begin
            k++;
            pointer++;
            if (k == code.length) begin
              wrap_chip_forward();
              epoch_samples.push_back(n + 1);
            end
          end
        end

        if ((n + 1) % BlockSamples == 0) pointer = (pointer < 6) ? pointer : 6;
      end
      while (next_cmd < cmds.size()) begin
        if (cmds[next_cmd].expect_kind != ExpectApplied) begin
          statuses.push_back(status_of(cmds[next_cmd].cmd, expect_status(cmds[next_cmd].expect_kind)
                             ));
        end
        next_cmd++;
      end
    endfunction

    function int dumps_total();
      return int'(dump_count);
    endfunction

    static function cmd_status_e expect_status(expect_e kind);
      case (kind)
        ExpectLate: return CmdLate;
        ExpectFlushed: return CmdFlushed;
        ExpectStopped: return CmdStopped;
        ExpectBadChannel: return CmdBadChannel;
        ExpectRange: return CmdAdjustRange;
        default: return CmdApplied;
      endcase
    endfunction

    static function int table_cos(int kk);
      real v = 7.0 * $cos(2.0 * 3.14159265358979 * (real'(kk) + 0.5) / 64.0);
      return (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
    endfunction

    static function int table_sin(int kk);
      real v = 7.0 * $sin(2.0 * 3.14159265358979 * (real'(kk) + 0.5) / 64.0);
      return (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
    endfunction
  endclass

endpackage
