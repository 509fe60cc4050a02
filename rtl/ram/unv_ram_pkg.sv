// SRAM macro catalogue and tiling choice for the RAM wrappers.
package unv_ram_pkg;

  // Arrays up to this size are built from flops
  localparam int FlopBitsMax = 4096;

  // Synthesis defines UNV_RAM_MACROS to map larger arrays onto macros
`ifdef UNV_RAM_MACROS
  localparam bit MacrosDefault = 1'b1;
`else
  localparam bit MacrosDefault = 1'b0;
`endif

  // ONE-PORT MACROS
  localparam int SpKinds = 8;

  typedef enum int {
    SP_256X256 = 0,
    SP_64X256  = 1,
    SP_256X128 = 2,
    SP_256X64  = 3,
    SP_256X32  = 4,
    SP_128X64  = 5,
    SP_2048X39 = 6,
    SP_512X8   = 7
  } sp_kind_e;

  function automatic int sp_depth(int kind);
    case (kind)
      SP_256X256: return 256;
      SP_64X256:  return 64;
      SP_256X128: return 256;
      SP_256X64:  return 256;
      SP_256X32:  return 256;
      SP_128X64:  return 128;
      SP_2048X39: return 2048;
      default:    return 512;
    endcase
  endfunction

  function automatic int sp_width(int kind);
    case (kind)
      SP_256X256: return 256;
      SP_64X256:  return 256;
      SP_256X128: return 128;
      SP_256X64:  return 64;
      SP_256X32:  return 32;
      SP_128X64:  return 64;
      SP_2048X39: return 39;
      default:    return 8;
    endcase
  endfunction

  // Cell area in square microns, rounded, from the macro Liberty files
  function automatic int sp_area(int kind);
    case (kind)
      SP_256X256: return 2752;
      SP_64X256:  return 1517;
      SP_256X128: return 1376;
      SP_256X64:  return 688;
      SP_256X32:  return 344;
      SP_128X64:  return 344;
      SP_2048X39: return 3354;
      default:    return 172;
    endcase
  endfunction

  // REGISTER FILES
  localparam int RfKinds = 3;

  typedef enum int {
    RF_128X64 = 0,
    RF_64X64  = 1,
    RF_32X46  = 2
  } rf_kind_e;

  function automatic int rf_depth(int kind);
    case (kind)
      RF_128X64: return 128;
      RF_64X64:  return 64;
      default:   return 32;
    endcase
  endfunction

  function automatic int rf_width(int kind);
    case (kind)
      RF_128X64: return 64;
      RF_64X64:  return 64;
      default:   return 46;
    endcase
  endfunction

  function automatic int rf_area(int kind);
    case (kind)
      RF_128X64: return 275;
      RF_64X64:  return 229;
      default:   return 82;
    endcase
  endfunction

  // TILING CHOICE
  function automatic int ceil_div(int value, int step);
    return (value + step - 1) / step;
  endfunction

  // Each tile is charged for its placement halo and pin escape, so a few large macros
  // beat many small ones of nearly the same area.
  localparam int TileCost = 200;

  function automatic int pick_sp(int depth, int width);
    int best;
    int best_area;
    int best_tiles;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int kind = 0; kind < SpKinds; kind++) begin
      int tiles;
      int area;
      tiles = ceil_div(depth, sp_depth(kind)) * ceil_div(width, sp_width(kind));
      area  = tiles * (sp_area(kind) + TileCost);
      if (kind == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = kind;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  function automatic int pick_rf(int depth, int width);
    int best;
    int best_area;
    int best_tiles;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int kind = 0; kind < RfKinds; kind++) begin
      int tiles;
      int area;
      tiles = ceil_div(depth, rf_depth(kind)) * ceil_div(width, rf_width(kind));
      area  = tiles * (rf_area(kind) + TileCost);
      if (kind == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = kind;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage
