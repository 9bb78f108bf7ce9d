// Macro shapes of the ASAP7 platform and the tiling choice of the RAM wrappers.
package bly_mem_pkg;

  // FLOP ARRAYS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int SHAPE_FLOPS = -1;

  // SINGLE-PORT SHAPES
  localparam int SP_SHAPES = 8;

  typedef enum int {
    SP_2048X39,
    SP_256X256,
    SP_64X256,
    SP_256X128,
    SP_256X64,
    SP_256X32,
    SP_128X64,
    SP_512X8
  } sp_shape_e;

  localparam int SP_WORDS[SP_SHAPES] = '{2048, 256, 64, 256, 256, 256, 128, 512};
  localparam int SP_BITS[SP_SHAPES] = '{39, 256, 256, 128, 64, 32, 64, 8};
  localparam int SP_AREA[SP_SHAPES] = '{  // hundredths of a square micron
      338698,
      279300,
      155610,
      140448,
      70224,
      35112,
      36115,
      17556
  };

  // ONE-READ ONE-WRITE SHAPES
  localparam int RF_SHAPES = 3;

  typedef enum int {
    RF_128X64,
    RF_64X64,
    RF_32X46
  } rf_shape_e;

  localparam int RF_WORDS[RF_SHAPES] = '{128, 64, 32};
  localparam int RF_BITS[RF_SHAPES] = '{64, 64, 46};
  localparam int RF_AREA[RF_SHAPES] = '{28090, 23408, 10214};

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Fewest macros first, then least area, so placement sees as few blocks as possible.
  function automatic int pick_sp_shape(int depth, int width);
    int best;
    int best_count;
    int best_area;
    int count;
    best = SHAPE_FLOPS;
    best_count = 0;
    best_area = 0;
    if (depth * width > FLOP_LIMIT_BITS) begin
      for (int shape = 0; shape < SP_SHAPES; shape++) begin
        count = ceil_div(depth, SP_WORDS[shape]) * ceil_div(width, SP_BITS[shape]);
        if (best == SHAPE_FLOPS || count < best_count ||
            (count == best_count && count * SP_AREA[shape] < best_area)) begin
          best = shape;
          best_count = count;
          best_area = count * SP_AREA[shape];
        end
      end
    end
    return best;
  endfunction

  function automatic int pick_rf_shape(int depth, int width);
    int best;
    int best_count;
    int best_area;
    int count;
    best = SHAPE_FLOPS;
    best_count = 0;
    best_area = 0;
    if (depth * width > FLOP_LIMIT_BITS) begin
      for (int shape = 0; shape < RF_SHAPES; shape++) begin
        count = ceil_div(depth, RF_WORDS[shape]) * ceil_div(width, RF_BITS[shape]);
        if (best == SHAPE_FLOPS || count < best_count ||
            (count == best_count && count * RF_AREA[shape] < best_area)) begin
          best = shape;
          best_count = count;
          best_area = count * RF_AREA[shape];
        end
      end
    end
    return best;
  endfunction

  function automatic int sp_words(int shape);
    return (shape == SHAPE_FLOPS) ? 1 : SP_WORDS[shape];
  endfunction

  function automatic int sp_bits(int shape);
    return (shape == SHAPE_FLOPS) ? 1 : SP_BITS[shape];
  endfunction

  function automatic int rf_words(int shape);
    return (shape == SHAPE_FLOPS) ? 1 : RF_WORDS[shape];
  endfunction

  function automatic int rf_bits(int shape);
    return (shape == SHAPE_FLOPS) ? 1 : RF_BITS[shape];
  endfunction

endpackage
