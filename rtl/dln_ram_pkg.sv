// RAM macro shapes

package dln_ram_pkg;

  // Arrays of this many bits or more go to macros
  localparam int unsigned RAM_MACRO_BITS = 4096;

  // Macro families of the platform
  typedef enum logic {
    MACRO_REGFILE,
    MACRO_SRAM
  } dln_macro_e;

  localparam int unsigned MAX_SHAPES = 4;

  function automatic int unsigned dln_macro_shapes(input dln_macro_e family);
    return (family == MACRO_REGFILE) ? 3 : 4;
  endfunction

  // Register files: 32x46, 64x64, 128x64. Single-port: 32x46, 256x64, 256x128, 2048x39.
  function automatic int unsigned dln_macro_depth(input dln_macro_e family,
                                                  input int unsigned shape);
    if (family == MACRO_REGFILE) begin
      case (shape)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (shape)
      0: return 32;
      1, 2: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned dln_macro_width(input dln_macro_e family,
                                                  input int unsigned shape);
    if (family == MACRO_REGFILE) begin
      return (shape == 0) ? 46 : 64;
    end
    case (shape)
      0: return 46;
      1: return 64;
      2: return 128;
      default: return 39;
    endcase
  endfunction

  // Macro area in units of 0.001 um2, from the Liberty files
  function automatic int unsigned dln_macro_area(input dln_macro_e family,
                                                 input int unsigned shape);
    if (family == MACRO_REGFILE) begin
      case (shape)
        0: return 82413;
        1: return 229324;
        default: return 275188;
      endcase
    end
    case (shape)
      0: return 61810;
      1: return 687971;
      2: return 1375941;
      default: return 3353857;
    endcase
  endfunction

  // Tiles needed to cover a size
  function automatic int unsigned dln_tiles(input int unsigned size, input int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // Pick the shape whose tiling has the least macro area, then the fewest tiles
  function automatic int unsigned dln_macro_best(input dln_macro_e family, input int unsigned depth,
                                                 input int unsigned width);
    int unsigned tiles;
    int unsigned area;
    int unsigned best_tiles;
    int unsigned best_area;
    dln_macro_best = 0;
    best_tiles = '1;
    best_area = '1;
    for (int unsigned shape = 0; shape < MAX_SHAPES; shape++) begin
      if (shape < dln_macro_shapes(family)) begin
        tiles = dln_tiles(depth, dln_macro_depth(family, shape)) *
            dln_tiles(width, dln_macro_width(family, shape));
        area = tiles * dln_macro_area(family, shape);
        if ((area < best_area) || ((area == best_area) && (tiles < best_tiles))) begin
          best_tiles = tiles;
          best_area = area;
          dln_macro_best = shape;
        end
      end
    end
  endfunction

endpackage
