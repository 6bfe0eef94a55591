// Macro shapes of the RAM wrappers and the choice of a wrapper's tiling.
package swr_ram_pkg;

  // Arrays up to 4,096 bits stay in flops
  localparam int unsigned RAM_MACRO_MIN_BITS = 4097;

  // MACRO FAMILIES
  // Register files are 1R1W with a bit write mask, the other family is single
  // port. Both read one cycle after the address, with the same pin timing for
  // every shape of a family.
  typedef enum logic {
    RAM_REGFILE,
    RAM_SINGLE_PORT
  } ram_family_t;

  localparam int unsigned RAM_REGFILE_SHAPES = 3;
  localparam int unsigned RAM_SINGLE_PORT_SHAPES = 9;

  function automatic int unsigned ram_shapes(input ram_family_t family);
    return (family == RAM_REGFILE) ? RAM_REGFILE_SHAPES : RAM_SINGLE_PORT_SHAPES;
  endfunction

  // SHAPES
  // Shape numbers follow the order of the macro instances in the wrappers.
  function automatic int unsigned ram_shape_depth(input ram_family_t family,
                                                  input int unsigned shape);
    if (family == RAM_REGFILE) begin
      case (shape)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (shape)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned ram_shape_width(input ram_family_t family,
                                                  input int unsigned shape);
    if (family == RAM_REGFILE) begin
      case (shape)
        0: return 46;
        default: return 64;
      endcase
    end
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint unsigned ram_shape_area(input ram_family_t family,
                                                     input int unsigned shape);  // 0.001 um2
    if (family == RAM_REGFILE) begin
      case (shape)
        0: return 82413;
        1: return 229324;
        default: return 275188;
      endcase
    end
    case (shape)
      0: return 56435;
      1: return 67185;
      2: return 75247;
      3: return 1517411;
      4: return 343985;
      5: return 343985;
      6: return 365484;
      7: return 2751883;
      default: return 3353857;
    endcase
  endfunction

  // TILING
  function automatic int unsigned ram_tiles(input int unsigned size, input int unsigned step);
    return (size + step - 1) / step;
  endfunction

  function automatic int unsigned ram_macros(input ram_family_t family, input int unsigned shape,
                                             input int unsigned depth, input int unsigned width);
    return ram_tiles(depth, ram_shape_depth(family, shape)) *
        ram_tiles(width, ram_shape_width(family, shape));
  endfunction

  // The tiling with the fewest macros wins, and the smaller area breaks a tie.
  // Placement gets harder with every macro, which costs more than the area that
  // a larger macro leaves unused.
  function automatic int unsigned ram_best_shape(
      input ram_family_t family, input int unsigned depth, input int unsigned width);
    int unsigned     best;
    int unsigned     best_count;
    longint unsigned best_area;
    int unsigned     count;
    longint unsigned area;
    best       = 0;
    best_count = ram_macros(family, 0, depth, width);
    best_area  = ram_shape_area(family, 0) * 64'(best_count);
    for (int unsigned shape = 1; shape < ram_shapes(family); shape++) begin
      count = ram_macros(family, shape, depth, width);
      area  = ram_shape_area(family, shape) * 64'(count);
      if ((count < best_count) || ((count == best_count) && (area < best_area))) begin
        best       = shape;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

endpackage
