// ============================================================================
// vfw_ram_pkg.sv : SRAM macro shapes and placement choice
// ============================================================================

package vfw_ram_pkg;

  // Arrays up to this size stay in flops unless a wrapper is forced
  localparam int unsigned FlopLimitBits = 4096;

  localparam int unsigned PortMacroKinds = 9;
  localparam int unsigned RegfileMacroKinds = 3;

  // Macro shapes in depth x width, as named in the PDK. The one-port kinds
  // are 64x256, 256x256, 256x32, 256x34, 128x64, 2048x39, 64x21, 64x25 and
  // 64x28. The register-file kinds are 128x64, 64x64 and 32x46.
  function automatic int unsigned macro_depth(bit regfile, int unsigned kind);
    if (regfile) begin
      case (kind)
        0:       return 128;
        1:       return 64;
        default: return 32;
      endcase
    end
    case (kind)
      0:       return 64;
      1:       return 256;
      2:       return 256;
      3:       return 256;
      4:       return 128;
      5:       return 2048;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(bit regfile, int unsigned kind);
    if (regfile) begin
      case (kind)
        0:       return 64;
        1:       return 64;
        default: return 46;
      endcase
    end
    case (kind)
      0:       return 256;
      1:       return 256;
      2:       return 32;
      3:       return 34;
      4:       return 64;
      5:       return 39;
      6:       return 21;
      7:       return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(bit regfile, int unsigned kind, int unsigned width,
                                              int unsigned depth);
    int unsigned columns;
    int unsigned rows;
    columns = (width + macro_width(regfile, kind) - 1) / macro_width(regfile, kind);
    rows    = (depth + macro_depth(regfile, kind) - 1) / macro_depth(regfile, kind);
    return columns * rows;
  endfunction

  function automatic int unsigned macro_waste(bit regfile, int unsigned kind, int unsigned width,
                                              int unsigned depth);
    return macro_tiles(regfile, kind, width, depth) * macro_width(regfile, kind) *
        macro_depth(regfile, kind) - width * depth;
  endfunction

  // Least wasted bits, then fewest tiles
  function automatic int unsigned best_macro(bit regfile, int unsigned width, int unsigned depth);
    int unsigned kinds;
    int unsigned best;
    kinds = regfile ? RegfileMacroKinds : PortMacroKinds;
    best  = 0;
    for (int unsigned kind = 1; kind < kinds; kind++) begin
      int unsigned waste;
      int unsigned best_waste;
      waste      = macro_waste(regfile, kind, width, depth);
      best_waste = macro_waste(regfile, best, width, depth);
      if ((waste < best_waste) || ((waste == best_waste) && (macro_tiles(
              regfile, kind, width, depth
          ) < macro_tiles(
              regfile, best, width, depth
          )))) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
