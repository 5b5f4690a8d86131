// ASAP7 RAM macro shapes

package mdp_ram_macro_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Single-port macros
  localparam int unsigned NUM_1P = 15;
  localparam int unsigned WORDS_1P[NUM_1P] = '{
      256,
      64,
      2048,
      256,
      256,
      256,
      256,
      128,
      512,
      64,
      64,
      64,
      64,
      64,
      32
  };
  localparam int unsigned WIDTH_1P[NUM_1P] = '{
      256,
      256,
      39,
      128,
      64,
      32,
      34,
      64,
      8,
      21,
      25,
      28,
      20,
      22,
      46
  };

  // Register files with one read and one write port
  localparam int unsigned NUM_1R1W = 3;
  localparam int unsigned WORDS_1R1W[NUM_1R1W] = '{128, 64, 32};
  localparam int unsigned WIDTH_1R1W[NUM_1R1W] = '{64, 64, 46};

  // Footprints in square micrometres, with a 2 um halo on every side
  // A fixed charge per macro is added to the footprint, so that a few large
  // macros win over many small ones of about the same area. It stands for
  // the read multiplexer and the wiring to each macro.
  localparam int unsigned AREA_1P[NUM_1P] = '{
      3278,
      1892,
      4151,
      1823,
      953,
      569,
      595,
      530,
      376,
      145,
      171,
      186,
      142,
      150,
      153
  };
  localparam int unsigned AREA_1R1W[NUM_1R1W] = '{465, 396, 210};
  localparam int unsigned MACRO_CHARGE = 200;

  function automatic int unsigned tiles(input int unsigned words, input int unsigned width,
                                        input int unsigned tile_words,
                                        input int unsigned tile_width);
    return ((words + tile_words - 1) / tile_words) * ((width + tile_width - 1) / tile_width);
  endfunction

  // Choose the macro with the smallest total footprint
  function automatic int unsigned pick_1p(input int unsigned words, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < NUM_1P; kind++) begin
      cost = tiles(words, width, WORDS_1P[kind], WIDTH_1P[kind]) * (AREA_1P[kind] + MACRO_CHARGE);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_1r1w(input int unsigned words, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < NUM_1R1W; kind++) begin
      cost = tiles(words, width, WORDS_1R1W[kind], WIDTH_1R1W[kind]) *
          (AREA_1R1W[kind] + MACRO_CHARGE);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
