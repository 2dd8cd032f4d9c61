// RAM macros of the PDK and the choice of macro for the array behind a RAM wrapper.
package nen_ram_pkg;

  typedef enum logic {
    RamSinglePort,
    RamOneReadOneWrite
  } ram_family_e;

  // Arrays above this size must be macros, because the flow refuses them in flops.
  localparam int unsigned MacroThresholdBits = 4096;

  // Synthesis maps the larger arrays onto macros, and simulation keeps behavioral arrays.
`ifdef NEN_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif

  // MACRO TABLE
  // Kinds are numbered within a family in the order of the wrapper's macro cases. Footprints
  // include the placement halo, in square micrometres.
  function automatic int unsigned macro_kinds(ram_family_e family);
    return (family == RamSinglePort) ? 6 : 3;
  endfunction

  function automatic int unsigned macro_words(ram_family_e family, int unsigned kind);
    if (family == RamSinglePort) begin
      case (kind)
        0: return 256;  // fakeram7_256x256
        1: return 64;  // fakeram7_64x256
        2: return 2048;  // fakeram7_2048x39
        3: return 256;  // fakeram_256x128
        4: return 256;  // fakeram_256x64
        default: return 512;  // fakeram_512x8
      endcase
    end
    case (kind)
      0: return 128;  // fakeregfile_128x64
      1: return 64;  // fakeregfile_64x64
      default: return 32;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned macro_bits(ram_family_e family, int unsigned kind);
    if (family == RamSinglePort) begin
      case (kind)
        0: return 256;
        1: return 256;
        2: return 39;
        3: return 128;
        4: return 64;
        default: return 8;
      endcase
    end
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(ram_family_e family, int unsigned kind);
    if (family == RamSinglePort) begin
      case (kind)
        0: return 3278;
        1: return 1892;
        2: return 4151;
        3: return 1823;
        4: return 953;
        default: return 376;
      endcase
    end
    case (kind)
      0: return 465;
      1: return 396;
      default: return 210;
    endcase
  endfunction

  // SELECTION
  function automatic int unsigned macro_tiles(ram_family_e family, int unsigned kind,
                                              int unsigned words, int unsigned bits);
    return ((words + macro_words(family, kind) - 1) / macro_words(family, kind)) *
        ((bits + macro_bits(family, kind) - 1) / macro_bits(family, kind));
  endfunction

  // The kind with the smallest total footprint wins, the lower kind on a tie.
  function automatic int unsigned pick_macro(ram_family_e family, int unsigned words,
                                             int unsigned bits);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < macro_kinds(family); kind++) begin
      if (macro_tiles(
              family, kind, words, bits
          ) * macro_footprint(
              family, kind
          ) < macro_tiles(
              family, best, words, bits
          ) * macro_footprint(
              family, best
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

  function automatic bit use_macros(int unsigned words, int unsigned bits);
    return MacrosEnabled && (words * bits > MacroThresholdBits);
  endfunction

endpackage
