// =============================================================================
// blr_ram_pkg.sv : ASAP7 RAM macro table and tiling choice
// =============================================================================

package blr_ram_pkg;

  // Each importing module uses only some of these items
  /* verilator lint_off UNUSEDPARAM */

  // Arrays up to this many bits are built from flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // ===========================================================================
  // Macros
  // ===========================================================================
  typedef enum logic [3:0] {
    MACRO_NONE         = 4'd0,
    FAKERAM7_64X21     = 4'd1,
    FAKERAM7_64X25     = 4'd2,
    FAKERAM7_64X28     = 4'd3,
    FAKERAM7_64X256    = 4'd4,
    FAKERAM7_128X64    = 4'd5,
    FAKERAM7_256X32    = 4'd6,
    FAKERAM7_256X34    = 4'd7,
    FAKERAM7_256X256   = 4'd8,
    FAKERAM7_2048X39   = 4'd9,
    FAKEREGFILE_32X46  = 4'd10,
    FAKEREGFILE_64X64  = 4'd11,
    FAKEREGFILE_128X64 = 4'd12
  } macro_e;

  localparam int unsigned MACRO_FIRST_SP = 1;
  localparam int unsigned MACRO_LAST_SP = 9;
  localparam int unsigned MACRO_FIRST_1R1W = 10;
  localparam int unsigned MACRO_LAST_1R1W = 12;

  // Depth, width and area (0.001 um2) from the platform liberty files
  function automatic int unsigned macro_depth(input macro_e macro);
    case (macro)
      FAKERAM7_64X21, FAKERAM7_64X25, FAKERAM7_64X28, FAKERAM7_64X256: return 64;
      FAKERAM7_128X64:                                                 return 128;
      FAKERAM7_256X32, FAKERAM7_256X34, FAKERAM7_256X256:              return 256;
      FAKERAM7_2048X39:                                                return 2048;
      FAKEREGFILE_32X46:                                               return 32;
      FAKEREGFILE_64X64:                                               return 64;
      FAKEREGFILE_128X64:                                              return 128;
      default:                                                         return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(input macro_e macro);
    case (macro)
      FAKERAM7_64X21:                                         return 21;
      FAKERAM7_64X25:                                         return 25;
      FAKERAM7_64X28:                                         return 28;
      FAKERAM7_256X32:                                        return 32;
      FAKERAM7_256X34:                                        return 34;
      FAKERAM7_2048X39:                                       return 39;
      FAKEREGFILE_32X46:                                      return 46;
      FAKERAM7_128X64, FAKEREGFILE_64X64, FAKEREGFILE_128X64: return 64;
      FAKERAM7_64X256, FAKERAM7_256X256:                      return 256;
      default:                                                return 1;
    endcase
  endfunction

  function automatic int unsigned macro_area(input macro_e macro);
    case (macro)
      FAKERAM7_64X21:     return 56435;
      FAKERAM7_64X25:     return 67185;
      FAKERAM7_64X28:     return 75247;
      FAKERAM7_64X256:    return 1517411;
      FAKERAM7_128X64:    return 343985;
      FAKERAM7_256X32:    return 343985;
      FAKERAM7_256X34:    return 365484;
      FAKERAM7_256X256:   return 2751883;
      FAKERAM7_2048X39:   return 3353857;
      FAKEREGFILE_32X46:  return 82413;
      FAKEREGFILE_64X64:  return 229324;
      FAKEREGFILE_128X64: return 275188;
      default:            return 0;
    endcase
  endfunction

  // ===========================================================================
  // Tiling
  // ===========================================================================
  function automatic int unsigned tile_rows(input macro_e macro, input int unsigned depth);
    return (depth + macro_depth(macro) - 1) / macro_depth(macro);
  endfunction

  function automatic int unsigned tile_columns(input macro_e macro, input int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  // Fewest macros first, then least total area
  function automatic macro_e select_macro(input int unsigned depth, input int unsigned width,
                                          input bit two_port);
    macro_e      best;
    macro_e      candidate;
    longint      best_count;
    longint      best_area;
    longint      count;
    longint      area;
    int unsigned first;
    int unsigned last;
    first      = two_port ? MACRO_FIRST_1R1W : MACRO_FIRST_SP;
    last       = two_port ? MACRO_LAST_1R1W : MACRO_LAST_SP;
    best       = MACRO_NONE;
    best_count = 0;
    best_area  = 0;
    for (int unsigned index = first; index <= last; index++) begin
      candidate = macro_e'(index);
      count     = longint'(tile_rows(candidate, depth)) * longint'(tile_columns(candidate, width));
      area      = count * longint'(macro_area(candidate));
      if (best == MACRO_NONE || count < best_count ||
          (count == best_count && area < best_area)) begin
        best       = candidate;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
