package cm_ram_pkg;

  // arrays up to this size stay as flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // placement and routing overhead of one macro, counted as storage bits when choosing a shape
  localparam int unsigned TILE_COST_BITS = 8192;

  // one-port macro shapes
  typedef enum int unsigned {
    RAM_1P_256X256 = 0,
    RAM_1P_64X256  = 1,
    RAM_1P_256X128 = 2,
    RAM_1P_256X64  = 3,
    RAM_1P_128X64  = 4,
    RAM_1P_256X32  = 5,
    RAM_1P_256X34  = 6,
    RAM_1P_2048X39 = 7,
    RAM_1P_64X21   = 8,
    RAM_1P_64X25   = 9,
    RAM_1P_64X28   = 10
  } cm_ram_1p_shape_e;

  localparam int unsigned RAM_1P_SHAPES = 11;
  localparam int unsigned RAM_1P_DEPTH[RAM_1P_SHAPES] = '{
      256,
      64,
      256,
      256,
      128,
      256,
      256,
      2048,
      64,
      64,
      64
  };
  localparam int unsigned RAM_1P_WIDTH[RAM_1P_SHAPES] = '{
      256,
      256,
      128,
      64,
      64,
      32,
      34,
      39,
      21,
      25,
      28
  };

  // register-file macro shapes
  typedef enum int unsigned {
    RAM_1R1W_128X64 = 0,
    RAM_1R1W_64X64  = 1,
    RAM_1R1W_32X46  = 2
  } cm_ram_1r1w_shape_e;

  localparam int unsigned RAM_1R1W_SHAPES = 3;
  localparam int unsigned RAM_1R1W_DEPTH[RAM_1R1W_SHAPES] = '{128, 64, 32};
  localparam int unsigned RAM_1R1W_WIDTH[RAM_1R1W_SHAPES] = '{64, 64, 46};

  function automatic int unsigned ram_tiles(input int unsigned depth, input int unsigned width,
                                            input int unsigned shape_depth,
                                            input int unsigned shape_width);
    return ((depth + shape_depth - 1) / shape_depth) * ((width + shape_width - 1) / shape_width);
  endfunction

  function automatic longint unsigned ram_cost(input int unsigned depth, input int unsigned width,
                                               input int unsigned shape_depth,
                                               input int unsigned shape_width);
    longint unsigned tiles;
    tiles = longint'(ram_tiles(depth, width, shape_depth, shape_width));
    return tiles * (longint'(shape_depth) * longint'(shape_width) + longint'(TILE_COST_BITS));
  endfunction

  // cheapest shape, the earlier one on a tie
  function automatic int unsigned ram_1p_shape(input int unsigned depth, input int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned shape = 1; shape < RAM_1P_SHAPES; shape++) begin
      if (ram_cost(
              depth, width, RAM_1P_DEPTH[shape], RAM_1P_WIDTH[shape]
          ) < ram_cost(
              depth, width, RAM_1P_DEPTH[best], RAM_1P_WIDTH[best]
          )) begin
        best = shape;
      end
    end
    return best;
  endfunction

  function automatic int unsigned ram_1r1w_shape(input int unsigned depth,
                                                 input int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned shape = 1; shape < RAM_1R1W_SHAPES; shape++) begin
      if (ram_cost(
              depth, width, RAM_1R1W_DEPTH[shape], RAM_1R1W_WIDTH[shape]
          ) < ram_cost(
              depth, width, RAM_1R1W_DEPTH[best], RAM_1R1W_WIDTH[best]
          )) begin
        best = shape;
      end
    end
    return best;
  endfunction

endpackage
