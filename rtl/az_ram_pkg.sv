// RAM wrapper macro shapes

package az_ram_pkg;

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  typedef enum logic {
    RAM_KIND_1P,
    RAM_KIND_1R1W
  } ram_kind_e;

  // Count the macros of each kind
  function automatic int unsigned macro_count(ram_kind_e kind);
    return (kind == RAM_KIND_1R1W) ? 3 : 9;
  endfunction

  // Macro shapes and footprints in square micrometres, including the 2 um placement halo
  function automatic int unsigned macro_depth(ram_kind_e kind, int unsigned index);
    if (kind == RAM_KIND_1R1W) begin
      case (index)
        0: return 128;
        1: return 64;
        default: return 32;
      endcase
    end
    case (index)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 64;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(ram_kind_e kind, int unsigned index);
    if (kind == RAM_KIND_1R1W) begin
      case (index)
        0: return 64;
        1: return 64;
        default: return 46;
      endcase
    end
    case (index)
      0: return 39;
      1: return 256;
      2: return 34;
      3: return 32;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      default: return 21;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(ram_kind_e kind, int unsigned index);
    if (kind == RAM_KIND_1R1W) begin
      case (index)
        0: return 465;
        1: return 396;
        default: return 210;
      endcase
    end
    case (index)
      0: return 4151;
      1: return 3278;
      2: return 595;
      3: return 569;
      4: return 530;
      5: return 1892;
      6: return 186;
      7: return 171;
      default: return 145;
    endcase
  endfunction

  // Pick the macro whose tiling takes the least area, the first one on a tie
  function automatic int unsigned best_macro(ram_kind_e kind, int unsigned width,
                                             int unsigned depth);
    int unsigned count = macro_count(kind);
    int unsigned best_index = 0;
    int unsigned best_area = 0;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned rows = (depth + macro_depth(kind, index) - 1) / macro_depth(kind, index);
      int unsigned columns = (width + macro_width(kind, index) - 1) / macro_width(kind, index);
      int unsigned area = rows * columns * macro_footprint(kind, index);
      if (index == 0 || area < best_area) begin
        best_index = index;
        best_area  = area;
      end
    end
    return best_index;
  endfunction

endpackage
