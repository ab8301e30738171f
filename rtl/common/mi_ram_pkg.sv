// =============================================================================
// mi_ram_pkg.sv : ASAP7 RAM macro shapes and tiling
// =============================================================================

package mi_ram_pkg;

  // ===========================================================================
  // Macro shapes
  // ===========================================================================
  // Shapes 0 to 4 are the one-port fakeram7 macros, 5 to 7 the register
  // files with one read and one write port.
  localparam int MACRO_MIN_BITS = 4096;

  typedef enum int {
    SHAPE_256X256 = 0,
    SHAPE_64X256 = 1,
    SHAPE_2048X39 = 2,
    SHAPE_128X64 = 3,
    SHAPE_256X32 = 4,
    SHAPE_RF_128X64 = 5,
    SHAPE_RF_64X64 = 6,
    SHAPE_RF_32X46 = 7
  } shape_e;

  localparam int FIRST_1P = 0;
  localparam int LAST_1P = 4;
  localparam int FIRST_2P = 5;
  localparam int LAST_2P = 7;

  function automatic int shape_words(input int shape);
    case (shape)
      SHAPE_256X256:   return 256;
      SHAPE_64X256:    return 64;
      SHAPE_2048X39:   return 2048;
      SHAPE_128X64:    return 128;
      SHAPE_256X32:    return 256;
      SHAPE_RF_128X64: return 128;
      SHAPE_RF_64X64:  return 64;
      SHAPE_RF_32X46:  return 32;
      default:         return 1;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      SHAPE_256X256:   return 256;
      SHAPE_64X256:    return 256;
      SHAPE_2048X39:   return 39;
      SHAPE_128X64:    return 64;
      SHAPE_256X32:    return 32;
      SHAPE_RF_128X64: return 64;
      SHAPE_RF_64X64:  return 64;
      SHAPE_RF_32X46:  return 46;
      default:         return 1;
    endcase
  endfunction

  // LEF outline grown by the 2 um placement halo, in um^2
  function automatic int shape_footprint(input int shape);
    case (shape)
      SHAPE_256X256:   return 3278;
      SHAPE_64X256:    return 1892;
      SHAPE_2048X39:   return 4151;
      SHAPE_128X64:    return 530;
      SHAPE_256X32:    return 569;
      SHAPE_RF_128X64: return 465;
      SHAPE_RF_64X64:  return 396;
      SHAPE_RF_32X46:  return 210;
      default:         return 0;
    endcase
  endfunction

  // ===========================================================================
  // Tiling
  // ===========================================================================
  function automatic int tile_rows(input int words, input int shape);
    return (words + shape_words(shape) - 1) / shape_words(shape);
  endfunction

  function automatic int tile_columns(input int width, input int shape);
    return (width + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  function automatic int tile_count(input int words, input int width, input int shape);
    return tile_rows(words, shape) * tile_columns(width, shape);
  endfunction

  // Smallest total footprint, then fewest tiles
  function automatic int best_shape(input int words, input int width, input bit two_port);
    int first;
    int last;
    int best;
    int best_cost;
    int cost;
    first = two_port ? FIRST_2P : FIRST_1P;
    last = two_port ? LAST_2P : LAST_1P;
    best = first;
    best_cost = tile_count(words, width, first) * shape_footprint(first);
    for (int shape = first + 1; shape <= last; shape++) begin
      cost = tile_count(words, width, shape) * shape_footprint(shape);
      if (cost < best_cost || (cost == best_cost && tile_count(
              words, width, shape
          ) < tile_count(
              words, width, best
          ))) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
