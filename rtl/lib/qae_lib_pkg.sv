// Macro shapes and selection rules of the RAM wrappers
package qae_lib_pkg;

  // Arrays up to this size stay flops in every build
  localparam int unsigned MaxFlopBits = 4096;

  // Placement halo on each side of a macro, in nm
  localparam longint unsigned MacroHalo = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;  // footprint in nm
    int unsigned size_y;
  } macro_shape_t;

  // One-port macros, index order is the tie-break
  localparam int unsigned NumShapes1p = 15;
  localparam int unsigned Fakeram7x256x256 = 0;
  localparam int unsigned Fakeram7x64x256 = 1;
  localparam int unsigned Fakeram7x2048x39 = 2;
  localparam int unsigned Fakeram7x256x32 = 3;
  localparam int unsigned Fakeram7x256x34 = 4;
  localparam int unsigned Fakeram7x128x64 = 5;
  localparam int unsigned Fakeram7x64x21 = 6;
  localparam int unsigned Fakeram7x64x25 = 7;
  localparam int unsigned Fakeram7x64x28 = 8;
  localparam int unsigned Fakeram256x128 = 9;
  localparam int unsigned Fakeram256x64 = 10;
  localparam int unsigned Fakeram32x46 = 11;
  localparam int unsigned Fakeram512x8 = 12;
  localparam int unsigned Fakeram64x20 = 13;
  localparam int unsigned Fakeram64x22 = 14;

  localparam macro_shape_t Shapes1p[NumShapes1p] = '{
      '{depth: 256, width: 256, size_x: 33250, size_y: 84000},
      '{depth: 64, width: 256, size_x: 33250, size_y: 46800},
      '{depth: 2048, width: 39, size_x: 20330, size_y: 166600},
      '{depth: 256, width: 32, size_x: 8360, size_y: 42000},
      '{depth: 256, width: 34, size_x: 8930, size_y: 42000},
      '{depth: 128, width: 64, size_x: 16720, size_y: 21600},
      '{depth: 64, width: 21, size_x: 5510, size_y: 11200},
      '{depth: 64, width: 25, size_x: 13110, size_y: 6000},
      '{depth: 64, width: 28, size_x: 14630, size_y: 6000},
      '{depth: 256, width: 128, size_x: 16720, size_y: 84000},
      '{depth: 256, width: 64, size_x: 16720, size_y: 42000},
      '{depth: 32, width: 46, size_x: 6080, size_y: 11200},
      '{depth: 512, width: 8, size_x: 4180, size_y: 42000},
      '{depth: 64, width: 20, size_x: 5320, size_y: 11200},
      '{depth: 64, width: 22, size_x: 5890, size_y: 11200}
  };

  // Register files: one read and one write port with a bit write mask
  localparam int unsigned NumShapes2p = 3;
  localparam int unsigned Fakeregfile128x64 = 0;
  localparam int unsigned Fakeregfile64x64 = 1;
  localparam int unsigned Fakeregfile32x46 = 2;

  localparam macro_shape_t Shapes2p[NumShapes2p] = '{
      '{depth: 128, width: 64, size_x: 8360, size_y: 33600},
      '{depth: 64, width: 64, size_x: 8360, size_y: 28000},
      '{depth: 32, width: 46, size_x: 6080, size_y: 16800}
  };

  // Narrow register file arrays are folded, several words to a row
  localparam int unsigned MaxFoldLog2 = 6;

  typedef struct packed {
    int unsigned shape;
    int unsigned fold_log2;
  } macro_choice_t;

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Placed area with halo, in square nm
  function automatic longint unsigned footprint(int unsigned size_x, int unsigned size_y);
    return (longint'(size_x) + 2 * MacroHalo) * (longint'(size_y) + 2 * MacroHalo);
  endfunction

  function automatic longint unsigned tiling_cost(macro_shape_t shape, int unsigned depth,
                                                  int unsigned width);
    longint unsigned tiles;
    tiles = longint'(ceil_div(depth, shape.depth)) * longint'(ceil_div(width, shape.width));
    return tiles * footprint(shape.size_x, shape.size_y);
  endfunction

  // Cheapest one-port tiling of a depth x width array
  function automatic int unsigned choose_1p(int unsigned depth, int unsigned width);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned best;
    best = 0;
    best_cost = tiling_cost(Shapes1p[0], depth, width);
    for (int unsigned i = 1; i < NumShapes1p; i++) begin
      cost = tiling_cost(Shapes1p[i], depth, width);
      if (cost < best_cost) begin
        best_cost = cost;
        best = i;
      end
    end
    return best;
  endfunction

  // Cheapest register file tiling, trying every fold that fits a row
  function automatic macro_choice_t choose_2p(int unsigned depth, int unsigned width);
    longint unsigned best_cost;
    longint unsigned cost;
    macro_choice_t   best;
    best = '{shape: 0, fold_log2: 0};
    best_cost = tiling_cost(Shapes2p[0], depth, width);
    for (int unsigned i = 0; i < NumShapes2p; i++) begin
      for (int unsigned f = 0; f <= MaxFoldLog2; f++) begin
        if (f == 0 || (width << f) <= Shapes2p[i].width) begin
          cost = tiling_cost(Shapes2p[i], ceil_div(depth, 1 << f), width << f);
          if (cost < best_cost) begin
            best_cost = cost;
            best = '{shape: i, fold_log2: f};
          end
        end
      end
    end
    return best;
  endfunction

  // Next state of the per-instance noise generator of the RAM models
  function automatic logic [63:0] noise_step(logic [63:0] value);
    logic [63:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 7);
    return next ^ (next << 17);
  endfunction

endpackage
