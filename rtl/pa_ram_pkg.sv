// ============================================================================
// pa_ram_pkg.sv : ASAP7 RAM macro table and selection
// ============================================================================

package pa_ram_pkg;

  // ==========================================================================
  // Macro table
  // ==========================================================================
  typedef enum int unsigned {
    FAKERAM7_2048X39   = 0,
    FAKERAM7_256X256   = 1,
    FAKERAM7_64X256    = 2,
    FAKERAM_256X128    = 3,
    FAKERAM_256X64     = 4,
    FAKERAM7_128X64    = 5,
    FAKERAM7_256X34    = 6,
    FAKERAM7_256X32    = 7,
    FAKERAM_512X8      = 8,
    FAKERAM_32X46      = 9,
    FAKERAM7_64X28     = 10,
    FAKERAM7_64X25     = 11,
    FAKERAM_64X22      = 12,
    FAKERAM7_64X21     = 13,
    FAKERAM_64X20      = 14,
    FAKEREGFILE_128X64 = 15,
    FAKEREGFILE_64X64  = 16,
    FAKEREGFILE_32X46  = 17
  } macro_e;

  localparam int unsigned MACRO_COUNT = 18;

  typedef enum logic {
    MACRO_SP = 1'b0,
    MACRO_RF = 1'b1
  } macro_kind_e;

  typedef struct packed {
    macro_kind_e kind;
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  // Footprints are in units of 10 nm.
  function automatic macro_shape_t macro_shape(macro_e macro);
    case (macro)
      FAKERAM7_2048X39:   return '{MACRO_SP, 2048, 39, 2033, 16660};
      FAKERAM7_256X256:   return '{MACRO_SP, 256, 256, 3325, 8400};
      FAKERAM7_64X256:    return '{MACRO_SP, 64, 256, 3325, 4680};
      FAKERAM_256X128:    return '{MACRO_SP, 256, 128, 1672, 8400};
      FAKERAM_256X64:     return '{MACRO_SP, 256, 64, 1672, 4200};
      FAKERAM7_128X64:    return '{MACRO_SP, 128, 64, 1672, 2160};
      FAKERAM7_256X34:    return '{MACRO_SP, 256, 34, 893, 4200};
      FAKERAM7_256X32:    return '{MACRO_SP, 256, 32, 836, 4200};
      FAKERAM_512X8:      return '{MACRO_SP, 512, 8, 418, 4200};
      FAKERAM_32X46:      return '{MACRO_SP, 32, 46, 608, 1120};
      FAKERAM7_64X28:     return '{MACRO_SP, 64, 28, 1463, 600};
      FAKERAM7_64X25:     return '{MACRO_SP, 64, 25, 1311, 600};
      FAKERAM_64X22:      return '{MACRO_SP, 64, 22, 589, 1120};
      FAKERAM7_64X21:     return '{MACRO_SP, 64, 21, 551, 1120};
      FAKERAM_64X20:      return '{MACRO_SP, 64, 20, 532, 1120};
      FAKEREGFILE_128X64: return '{MACRO_RF, 128, 64, 836, 3360};
      FAKEREGFILE_64X64:  return '{MACRO_RF, 64, 64, 836, 2800};
      default:            return '{MACRO_RF, 32, 46, 608, 1680};
    endcase
  endfunction

  // ==========================================================================
  // Selection
  // ==========================================================================
  // Simulation keeps every array in flops, because the macros have no models
  // of their own. In synthesis, arrays up to RAM_FLOP_LIMIT bits stay in
  // flops. Every macro instance is charged a 2 um halo on each side plus a
  // fixed 400 um2, so that a wide array is not split into dozens of small
  // macros to save a few bits.
`ifdef SYNTHESIS
  localparam bit RAM_MACROS = 1'b1;
`else
  localparam bit RAM_MACROS = 1'b0;
`endif
  localparam int unsigned RAM_FLOP_LIMIT = 4096;
  localparam longint unsigned MACRO_HALO = 400;
  localparam longint unsigned MACRO_OVERHEAD = 4_000_000;

  typedef struct packed {
    macro_e      macro;
    int unsigned rows;
    int unsigned cols;
    int unsigned tile_depth;
    int unsigned tile_width;
    int unsigned tile_addr_width;
    int unsigned row_width;
  } macro_tiling_t;

  function automatic int unsigned index_width(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  function automatic bit macro_needed(int unsigned depth, int unsigned width);
    return RAM_MACROS && depth * width > RAM_FLOP_LIMIT;
  endfunction

  function automatic int unsigned macro_rows(int unsigned depth, macro_e macro);
    return (depth + macro_shape(macro).depth - 1) / macro_shape(macro).depth;
  endfunction

  function automatic int unsigned macro_cols(int unsigned width, macro_e macro);
    return (width + macro_shape(macro).width - 1) / macro_shape(macro).width;
  endfunction

  function automatic longint unsigned macro_cost(int unsigned depth, int unsigned width,
                                                 macro_e macro);
    longint unsigned count = 64'(macro_rows(depth, macro)) * 64'(macro_cols(width, macro));
    longint unsigned size_x = 64'(macro_shape(macro).size_x) + MACRO_HALO;
    longint unsigned size_y = 64'(macro_shape(macro).size_y) + MACRO_HALO;
    return count * (size_x * size_y + MACRO_OVERHEAD);
  endfunction

  // The cheapest macro of the kind wins, and a tie goes to the earlier entry.
  function automatic macro_e macro_pick(int unsigned depth, int unsigned width, macro_kind_e kind);
    longint unsigned best_cost = 0;
    macro_e          best = FAKERAM7_2048X39;
    bit              found = 1'b0;
    for (int unsigned m = 0; m < MACRO_COUNT; m++) begin
      longint unsigned cost = macro_cost(depth, width, macro_e'(m));
      if (macro_shape(macro_e'(m)).kind == kind && (!found || cost < best_cost)) begin
        found     = 1'b1;
        best_cost = cost;
        best      = macro_e'(m);
      end
    end
    return best;
  endfunction

  function automatic macro_tiling_t macro_tiling(int unsigned depth, int unsigned width,
                                                 macro_kind_e kind);
    macro_e macro = macro_pick(depth, width, kind);
    return
    '{
        macro: macro,
        rows: macro_rows(depth, macro),
        cols: macro_cols(width, macro),
        tile_depth: macro_shape(macro).depth,
        tile_width: macro_shape(macro).width,
        tile_addr_width: $clog2(macro_shape(macro).depth),
        row_width: index_width(macro_rows(depth, macro))
    }
    ;
  endfunction

endpackage
