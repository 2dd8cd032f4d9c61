// Chip-by-chip reference of the code definition, written from the specification alone.
package code_ref_pkg;
  import nen_pkg::*;

  localparam int RamWords = 4096;
  localparam int ChipModulus = 65536;
  localparam int LfsrMask = (1 << LfsrWidth) - 1;

  typedef logic [63:0] word_t;

  class code_ref;
    word_t ram[RamWords];

    function new();
      foreach (ram[i]) ram[i] = '0;
    endfunction

    function bit ram_bit(int base, int index);
      int word = (base + index / 64) % RamWords;
      return ram[word][index%64];
    endfunction

    static function bit parity(int value);
      bit p = 0;
      for (int i = 0; i < LfsrWidth; i++) p ^= value[i];
      return p;
    endfunction

    // One shift of one register, with its restart count.
    static function void shift(ref int state, ref int count, input int feedback_mask,
                               input int restart, input int init);
      int feedback = parity(state & feedback_mask);
      state = ((state << 1) | feedback) & LfsrMask;
      count = (count + 1) % ChipModulus;
      if (restart != 0 && count == restart) begin
        state = init;
        count = 0;
      end
    endfunction

    function void fill(input code_cfg_t cfg, input code_gen_state_t start, input int count,
                       output logic [WindowChips-1:0] chips, output code_gen_state_t after);
      int g1 = int'(start.g1_state);
      int g2 = int'(start.g2_state);
      int c1 = int'(start.g1_count);
      int c2 = int'(start.g2_count);
      int chip = int'(start.chip);
      int secondary = int'(start.secondary_index);
      int length = (cfg.length == 0) ? ChipModulus : int'(cfg.length);
      int secondary_length = int'(cfg.secondary_length);

      chips = '0;
      for (int j = 0; j < count; j++) begin
        bit primary;
        bit second;

        if (cfg.source == CodeLfsr) begin
          primary = parity(g1 & int'(cfg.g1_output)) ^ parity(g2 & int'(cfg.g2_output));
        end else begin
          primary = ram_bit(int'(cfg.memory_base), chip);
        end
        second   = (secondary_length == 0) ? 1'b0 : ram_bit(int'(cfg.secondary_base), secondary);
        chips[j] = primary ^ second;

        if (cfg.source == CodeLfsr) begin
          shift(g1, c1, int'(cfg.g1_feedback), int'(cfg.g1_restart), int'(cfg.g1_init));
          shift(g2, c2, int'(cfg.g2_feedback), int'(cfg.g2_restart), int'(cfg.g2_init));
        end

        if (chip + 1 == length) begin
          chip = 0;
          if (cfg.source == CodeLfsr) begin
            g1 = int'(cfg.g1_init);
            g2 = int'(cfg.g2_init);
            c1 = 0;
            c2 = 0;
          end
          if (secondary_length == 0) secondary = 0;
          else
            secondary = ((secondary + 1) % ChipModulus == secondary_length) ? 0 :
              (secondary + 1) % ChipModulus;
        end else begin
          chip = (chip + 1) % ChipModulus;
        end
      end

      after.g1_state = LfsrWidth'(g1);
      after.g2_state = LfsrWidth'(g2);
      after.g1_count = CodeChipWidth'(c1);
      after.g2_count = CodeChipWidth'(c2);
      after.chip = CodeChipWidth'(chip);
      after.secondary_index = CodeChipWidth'(secondary);
    endfunction
  endclass

  // GPS L1 C/A
  // G2 phase selector stages and the first ten chips in octal, PRN 1 to 32, from the public interface specification.
  localparam int CaTapA[32] = '{
      2,
      3,
      4,
      5,
      1,
      2,
      1,
      2,
      3,
      2,
      3,
      5,
      6,
      7,
      8,
      9,
      1,
      2,
      3,
      4,
      5,
      6,
      1,
      4,
      5,
      6,
      7,
      8,
      1,
      2,
      3,
      4
  };
  localparam int CaTapB[32] = '{
      6,
      7,
      8,
      9,
      9,
      10,
      8,
      9,
      10,
      3,
      4,
      6,
      7,
      8,
      9,
      10,
      4,
      5,
      6,
      7,
      8,
      9,
      3,
      6,
      7,
      8,
      9,
      10,
      6,
      7,
      8,
      9
  };
  localparam int CaFirstChips[32] = '{
      'o1440,
      'o1620,
      'o1710,
      'o1744,
      'o1133,
      'o1455,
      'o1131,
      'o1454,
      'o1626,
      'o1504,
      'o1642,
      'o1750,
      'o1764,
      'o1772,
      'o1775,
      'o1776,
      'o1156,
      'o1467,
      'o1633,
      'o1715,
      'o1746,
      'o1763,
      'o1063,
      'o1706,
      'o1743,
      'o1761,
      'o1770,
      'o1774,
      'o1127,
      'o1453,
      'o1625,
      'o1712
  };

  function automatic code_cfg_t ca_cfg(int prn);
    code_cfg_t cfg = '0;
    cfg.source = CodeLfsr;
    cfg.g1_feedback = 14'h0204;
    cfg.g1_output = 14'h0200;
    cfg.g1_init = 14'h03FF;
    cfg.g2_feedback = 14'h03A6;
    cfg.g2_output = LfsrWidth'((1 << (CaTapA[prn-1] - 1)) | (1 << (CaTapB[prn-1] - 1)));
    cfg.g2_init = 14'h03FF;
    cfg.length = 16'd1023;
    return cfg;
  endfunction

  function automatic code_gen_state_t start_state(code_cfg_t cfg);
    code_gen_state_t state = '0;
    state.g1_state = cfg.g1_init;
    state.g2_state = cfg.g2_init;
    return state;
  endfunction

endpackage
