// Shapes of the kit's RAM macros and the choice of a tile for the RAM wrappers.
package eam_ram_pkg;

  localparam int FLOP_MAX_BITS = 4096;  // larger arrays map to macros in synthesis
  localparam int NO_SHAPE = -1;

  // ==========================================================================
  // SHAPES
  // ==========================================================================
  // One-port macros: fakeram7 2048x39, 256x256, 256x34, 256x32, 128x64, 64x256.
  // Register files: fakeregfile 128x64, 64x64, 32x46.
  function automatic int shapes(input bit register_file);
    return register_file ? 3 : 6;
  endfunction

  function automatic int shape_depth(input bit register_file, input int shape);
    if (register_file) begin
      case (shape)
        0: return 128;
        1: return 64;
        default: return 32;
      endcase
    end
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int shape_width(input bit register_file, input int shape);
    if (register_file) begin
      case (shape)
        0: return 64;
        1: return 64;
        default: return 46;
      endcase
    end
    case (shape)
      0: return 39;
      1: return 256;
      2: return 34;
      3: return 32;
      4: return 64;
      default: return 256;
    endcase
  endfunction

  // Footprint with the 2 um placement halo on each side, in square micrometres
  function automatic int shape_footprint(input bit register_file, input int shape);
    if (register_file) begin
      case (shape)
        0: return 465;
        1: return 396;
        default: return 210;
      endcase
    end
    case (shape)
      0: return 4151;
      1: return 3278;
      2: return 595;
      3: return 569;
      4: return 530;
      default: return 1892;
    endcase
  endfunction

  // ==========================================================================
  // TILE CHOICE
  // ==========================================================================
  // Least footprint, then fewest macros
  function automatic int best_shape(input bit register_file, input int depth, input int width);
    int best = NO_SHAPE;
    int best_area = 0;
    int best_count = 0;
    for (int shape = 0; shape < shapes(register_file); shape++) begin
      int rows = (depth + shape_depth(
          register_file, shape
      ) - 1) / shape_depth(
          register_file, shape
      );
      int cols = (width + shape_width(
          register_file, shape
      ) - 1) / shape_width(
          register_file, shape
      );
      int count = rows * cols;
      int area = count * shape_footprint(register_file, shape);
      if (best == NO_SHAPE || area < best_area || (area == best_area && count < best_count)) begin
        best = shape;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage
