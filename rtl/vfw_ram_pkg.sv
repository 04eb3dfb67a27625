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

  // Cell area of each register-file kind in thousandths of a square micron,
  // from the PDK's Liberty files
  function automatic int unsigned regfile_area(int unsigned kind);
    case (kind)
      0:       return 275188;
      1:       return 229324;
      default: return 82413;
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

  // Register-file kinds are chosen by least macro area, then least wasted
  // bits, because the small ones cost more area per bit (a 512 x 9 array
  // takes 4 tiles of 128 x 64 in less area than 16 tiles of 32 x 46).
  // One-port kinds are chosen by least wasted bits, which keeps each wide
  // array in few macros. By area alone the 64 x 256 ACL slices would split
  // into 13 macros of 64 x 21.
  function automatic bit better_macro(bit regfile, int unsigned kind, int unsigned best,
                                      int unsigned width, int unsigned depth);
    int unsigned area;
    int unsigned best_area;
    int unsigned waste;
    int unsigned best_waste;
    int unsigned tiles;
    int unsigned best_tiles;
    tiles      = macro_tiles(regfile, kind, width, depth);
    best_tiles = macro_tiles(regfile, best, width, depth);
    area       = regfile ? tiles * regfile_area(kind) : 0;
    best_area  = regfile ? best_tiles * regfile_area(best) : 0;
    waste      = macro_waste(regfile, kind, width, depth);
    best_waste = macro_waste(regfile, best, width, depth);
    if (area != best_area) begin
      return area < best_area;
    end
    if (waste != best_waste) begin
      return waste < best_waste;
    end
    return tiles < best_tiles;
  endfunction

  function automatic int unsigned best_macro(bit regfile, int unsigned width, int unsigned depth);
    int unsigned kinds;
    int unsigned best;
    kinds = regfile ? RegfileMacroKinds : PortMacroKinds;
    best  = 0;
    for (int unsigned kind = 1; kind < kinds; kind++) begin
      if (better_macro(regfile, kind, best, width, depth)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
