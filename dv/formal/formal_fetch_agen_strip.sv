// Plane address generator: strip walk of a rotated plane

module formal_fetch_agen_strip
  import mdp_pkg::*;
#(
    parameter  bit          CHROMA        = 1'b0,
    // Bounds on the crop's surface columns and rows and on the pitch in tiles
    parameter  int unsigned COLUMN_LIMIT  = 128,
    parameter  int unsigned ROW_LIMIT     = 512,
    parameter  int unsigned PITCH_LIMIT   = 32,
    localparam int unsigned BEAT_SHIFT    = $clog2(AXI_BEAT_BYTES),
    localparam int unsigned BEAT_ADDR_W   = AXI_ADDR_W - BEAT_SHIFT,
    localparam int unsigned TILE_SHIFT    = $clog2(TILE_BYTES),
    localparam int unsigned TILE_ADDR_W   = AXI_ADDR_W - TILE_SHIFT,
    localparam int unsigned PITCH_TILES_W = PITCH_W
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input layer_cfg_t                     i_cfg,
    input logic                           i_start,
    input logic                           i_walk,
    input logic                           i_field,
    input logic                           i_abort,
    input logic                           i_take,
    // Generator state, tied to the generator's own registers by the proof
    // script so that induction can relate it to the reference
    input logic       [              1:0] i_state_state,
    input logic       [              1:0] i_state_strip_state,
    input logic       [              1:0] i_state_strip_step,
    input logic                           i_state_strip_up,
    input logic       [      COORD_W-1:0] i_state_strip_first,
    input logic       [      COORD_W-1:0] i_state_strips,
    input logic       [      COORD_W-1:0] i_state_tile_first,
    input logic       [      COORD_W-1:0] i_state_tiles,
    input logic       [  TILE_ADDR_W-1:0] i_state_base_tile,
    input logic       [PITCH_TILES_W-1:0] i_state_pitch_tiles,
    input logic       [  TILE_ADDR_W-1:0] i_state_tile_offset,
    input logic       [  TILE_ADDR_W-1:0] i_state_first_tile,
    input logic       [  TILE_ADDR_W-1:0] i_state_tile,
    input logic       [  TILE_ADDR_W-1:0] i_state_strip_tile,
    input logic       [      COORD_W-1:0] i_state_tiles_left,
    input logic       [      COORD_W-1:0] i_state_strips_left
);

  localparam int unsigned ROW_BITS = $clog2(ROW_LIMIT);
  localparam int unsigned PITCH_BITS = $clog2(PITCH_LIMIT);
  localparam int unsigned STATE_IDLE = 0;
  localparam int unsigned STATE_SETUP = 1;
  localparam int unsigned STATE_RUN = 2;

  logic                   o_valid;
  logic [BEAT_ADDR_W-1:0] o_beat_addr;
  logic [            2:0] o_beats;
  logic                   o_active;

  // The proof script elaborates the generator with the same CHROMA
  mdp_fetch_agen u_agen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_start    (i_start),
      .i_walk     (i_walk),
      .i_field    (i_field),
      .i_abort    (i_abort),
      .o_valid    (o_valid),
      .o_beat_addr(o_beat_addr),
      .o_beats    (o_beats),
      .i_take     (i_take),
      .o_active   (o_active)
  );

  // Start in reset
  logic started_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign check = i_rst_n && started_r;

  // Formats that can be rotated, and the element size of the plane
  function automatic logic two_plane(input fmt_e fmt);
    return fmt == FMT_NV12 || fmt == FMT_NV21 || fmt == FMT_P010;
  endfunction

  function automatic logic rotatable(input fmt_e fmt);
    return fmt <= FMT_P010 && fmt != FMT_RGB888 && fmt != FMT_UYVY && fmt != FMT_YUY2;
  endfunction

  // Rows of a tile as a shift: T = 64 / e (section Tiled surfaces)
  function automatic int tile_row_shift(input fmt_e fmt);
    if (CHROMA) begin
      return (fmt == FMT_P010) ? 4 : 5;
    end
    unique case (fmt)
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_P010: return 5;
      FMT_INDEX8, FMT_NV12, FMT_NV21: return 6;
      default: return 4;
    endcase
  endfunction

  // Strip walk and window of one plane
  typedef struct packed {
    logic [31:0] strip_first;
    logic [31:0] strips;
    logic [31:0] tile_first;
    logic [31:0] tiles;
    logic [31:0] tx_first;
    logic [31:0] tx_last;
    logic [31:0] ty_first;
    logic [31:0] ty_last;
    logic        src_ok;
  } plane_walk_t;

  function automatic int odd_up(input int value);
    return value | 1;
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int abs_int(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // The rotated image's crop (section Rotated image), the lines and sample
  // positions of the plane and their strips and tiles (section Strip walk),
  // and the window of tiles (section Fetch)
  function automatic plane_walk_t walk_of(
      input rot_e rotation, input fmt_e fmt, input logic field_fetch,
      input logic [COORD_W-1:0] crop_x, input logic [COORD_W-1:0] crop_y,
      input logic [COORD_W-1:0] crop_w, input logic [COORD_W-1:0] crop_h,
      input logic [COORD_W-1:0] src_x, input logic [COORD_W-1:0] src_y,
      input logic [COORD_W-1:0] src_w, input logic [COORD_W-1:0] src_h);
    plane_walk_t result;
    int n_c, y_b, x_r, c_90, c_270;
    int vcrop_x, vcrop_y, vcrop_w, vcrop_h;
    int l0, l1, k0, k1;
    int f, g, h, e;
    int column0, column1, row0, row1;
    int x_min, x_max, y_min, y_max;
    int shift;
    n_c   = field_fetch ? 2 * int'(crop_w) : int'(crop_w);
    y_b   = int'(crop_y) + int'(crop_h) - 1;
    x_r   = int'(crop_x) + n_c - 1;
    c_90  = odd_up(y_b);
    c_270 = odd_up(x_r);
    if (rotation == ROT_90) begin
      vcrop_x = c_90 - y_b;
      vcrop_y = int'(crop_x[0]);
    end else begin
      vcrop_x = int'(crop_y[0]);
      vcrop_y = c_270 - x_r;
    end
    vcrop_w = int'(crop_h);
    vcrop_h = int'(crop_w);

    // Source rectangle of R inside R's crop (section Derived values)
    result.src_ok = src_w != '0 && src_h != '0 && int'(src_x) >= vcrop_x &&
        int'(src_x) + int'(src_w) <= vcrop_x + vcrop_w && int'(src_y) >= vcrop_y;
    if (field_fetch) begin
      result.src_ok = result.src_ok && src_y[0] == vcrop_y[0] &&
          ((int'(src_y) - vcrop_y) >>> 1) + int'(src_h) <= vcrop_h;
    end else begin
      result.src_ok = result.src_ok && int'(src_y) + int'(src_h) <= vcrop_y + vcrop_h;
    end

    // Lines, sample positions and the constants of the plane
    if (CHROMA) begin
      l0 = int'(src_y) >>> 1;
      l1 = min_int((int'(src_y) + int'(src_h)) >>> 1, (vcrop_y + vcrop_h - 1) >>> 1);
      k0 = int'(src_x) >>> 1;
      k1 = min_int((int'(src_x) + int'(src_w)) >>> 1, (vcrop_x + vcrop_w - 1) >>> 1);
      f  = int'(crop_x) >>> 1;
      g  = (c_270 - 1) >>> 1;
      h  = (c_90 - 1) >>> 1;
      e  = int'(crop_y) >>> 1;
    end else begin
      l0 = int'(src_y);
      l1 = int'(src_y) + (field_fetch ? 2 * int'(src_h) : int'(src_h)) - 1;
      k0 = int'(src_x);
      k1 = int'(src_x) + int'(src_w) - 1;
      f  = int'(crop_x) - vcrop_y;
      g  = c_270;
      h  = c_90;
      e  = int'(crop_y) - vcrop_x;
    end
    if (rotation == ROT_90) begin
      column0 = l0 + f;
      column1 = l1 + f;
      row0 = h - k0;
      row1 = h - k1;
    end else begin
      column0 = g - l0;
      column1 = g - l1;
      row0 = k0 + e;
      row1 = k1 + e;
    end
    shift = tile_row_shift(fmt);
    result.strip_first = 32'(column0 >>> 1);
    result.strips = 32'(abs_int((column1 >>> 1) - (column0 >>> 1)) + 1);
    result.tile_first = 32'(row0 >> shift);
    result.tiles = 32'(abs_int((row1 >> shift) - (row0 >> shift)) + 1);

    // Window of tiles
    x_min = int'(crop_x);
    x_max = int'(crop_x) + n_c - 1;
    y_min = int'(crop_y);
    y_max = y_b;
    if (CHROMA) begin
      x_min = x_min >>> 1;
      x_max = x_max >>> 1;
      y_min = y_min >>> 1;
      y_max = y_max >>> 1;
    end
    result.tx_first = 32'(x_min >>> 1);
    result.tx_last  = 32'(x_max >>> 1);
    result.ty_first = 32'(y_min >> shift);
    result.ty_last  = 32'(y_max >> shift);
    return result;
  endfunction

  // Settings of the start
  logic rotated;
  logic cfg_used;
  logic [AXI_ADDR_W-1:0] cfg_base;
  logic [PITCH_W-1:0] cfg_pitch;
  logic cfg_field_fetch;
  tile_walk_t cfg_walk;
  plane_walk_t cfg_derived;

  assign rotated = i_cfg.rotation == ROT_90 || i_cfg.rotation == ROT_270;
  assign cfg_used = i_cfg.owner != OWNER_NONE && i_cfg.vis && (!CHROMA || two_plane(i_cfg.fmt));
  assign cfg_base = CHROMA ? i_cfg.base1 : i_cfg.base0;
  assign cfg_pitch = CHROMA ? i_cfg.pitch1 : i_cfg.pitch0;
  assign cfg_field_fetch = i_cfg.field_fetch && !CHROMA;
  assign cfg_walk = i_cfg.walk[CHROMA];
  assign cfg_derived = walk_of(
      i_cfg.rotation,
      i_cfg.fmt,
      cfg_field_fetch,
      i_cfg.crop_x,
      i_cfg.crop_y,
      i_cfg.crop_w,
      i_cfg.crop_h,
      i_cfg.src_x,
      i_cfg.src_y,
      i_cfg.src_w,
      i_cfg.src_h
  );

  // What the checker guarantees of a used plane of a visible rotated layer:
  // format, alignment and the crop within the reduced size, a source
  // rectangle inside R's crop, and the walk fields of the Strip walk table
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_take || o_valid);
    end
    // An unrotated layer walks rows, which fetch_agen proves, so its start
    // needs no settings here
    if (i_start) begin
      assume (i_cfg.rotation != ROT_180);
    end
    if (i_start && i_walk && cfg_used && rotated) begin
      assume (rotatable(i_cfg.fmt) && !(i_cfg.field_fetch && two_plane(i_cfg.fmt)));
      assume (i_cfg.crop_w != '0 && i_cfg.crop_h != '0);
      assume (32'(i_cfg.crop_x) + (32'(i_cfg.crop_w) << i_cfg.field_fetch) <= COLUMN_LIMIT);
      assume (32'(i_cfg.crop_y) + 32'(i_cfg.crop_h) <= ROW_LIMIT);
      assume (cfg_base[TILE_SHIFT-1:0] == '0);
      assume (32'(cfg_pitch) < PITCH_LIMIT);
      assume (cfg_derived.src_ok);
      assume (32'(cfg_walk.strip_first) == cfg_derived.strip_first &&
              32'(cfg_walk.strips) == cfg_derived.strips &&
              32'(cfg_walk.tile_first) == cfg_derived.tile_first &&
              32'(cfg_walk.tiles) == cfg_derived.tiles);
    end
  end

  // Frame of the last start
  rot_e rotation_r;
  fmt_e fmt_r;
  logic field_fetch_r;
  logic [COORD_W-1:0] crop_x_r;
  logic [COORD_W-1:0] crop_y_r;
  logic [COORD_W-1:0] crop_w_r;
  logic [COORD_W-1:0] crop_h_r;
  logic [COORD_W-1:0] src_x_r;
  logic [COORD_W-1:0] src_y_r;
  logic [COORD_W-1:0] src_w_r;
  logic [COORD_W-1:0] src_h_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [PITCH_W-1:0] pitch_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rotation_r <= i_cfg.rotation;
      fmt_r <= i_cfg.fmt;
      field_fetch_r <= cfg_field_fetch;
      crop_x_r <= i_cfg.crop_x;
      crop_y_r <= i_cfg.crop_y;
      crop_w_r <= i_cfg.crop_w;
      crop_h_r <= i_cfg.crop_h;
      src_x_r <= i_cfg.src_x;
      src_y_r <= i_cfg.src_y;
      src_w_r <= i_cfg.src_w;
      src_h_r <= i_cfg.src_h;
      base_r <= cfg_base;
      pitch_r <= cfg_pitch;
    end
  end

  plane_walk_t walk;

  assign walk = walk_of(
      rotation_r,
      fmt_r,
      field_fetch_r,
      crop_x_r,
      crop_y_r,
      crop_w_r,
      crop_h_r,
      src_x_r,
      src_y_r,
      src_w_r,
      src_h_r
  );

  // Reference walk: strip s outer, tile t inner
  logic        active_r;
  logic [31:0] strip_r;
  logic [31:0] tile_r;
  logic        last_tile;

  assign last_tile = strip_r + 1 == walk.strips && tile_r + 1 == walk.tiles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= i_walk && cfg_used && rotated;
      strip_r  <= '0;
      tile_r   <= '0;
    end else if (i_abort) begin
      active_r <= 1'b0;
    end else if (i_take && active_r) begin
      if (last_tile) begin
        active_r <= 1'b0;
      end else if (tile_r + 1 == walk.tiles) begin
        strip_r <= strip_r + 1;
        tile_r  <= '0;
      end else begin
        tile_r <= tile_r + 1;
      end
    end
  end

  // Tile of the reference position and its address
  logic [31:0] tx;
  logic [31:0] ty;

  assign tx = (rotation_r == ROT_90) ? walk.strip_first + strip_r : walk.strip_first - strip_r;
  assign ty = (rotation_r == ROT_90) ? walk.tile_first - tile_r : walk.tile_first + tile_r;

  function automatic logic [TILE_ADDR_W-1:0] tile_addr(input logic [31:0] column,
                                                       input logic [31:0] row);
    logic [AXI_ADDR_W-1:0] addr;
    addr = base_r + AXI_ADDR_W'(ROW_BITS'(row) * PITCH_BITS'(pitch_r)) * AXI_ADDR_W'(TILE_BYTES) +
        AXI_ADDR_W'(column * TILE_BYTES);
    return addr[AXI_ADDR_W-1:TILE_SHIFT];
  endfunction

  // Each burst is one whole tile, at BASE + (ty x PITCH + tx) x 128
  tile_follows :
  assert property (@(posedge i_clk) !check || !active_r || !o_valid ||
      (o_beats == 3'(AXI_MAX_BEATS) && o_beat_addr == {tile_addr(
      tx, ty
  ), 2'b00}));

  // inside the plane's window of tiles
  tile_in_window :
  assert property (@(posedge i_clk) !check || !active_r || !o_valid ||
      (tx >= walk.tx_first && tx <= walk.tx_last && ty >= walk.ty_first && ty <= walk.ty_last));

  // in walk order: the reference visits each (strip, tile) once, strip by
  // strip and tile by tile, and the burst is always the reference's tile
  walk_in_order :
  assert property (@(posedge i_clk) !check || !active_r ||
      (strip_r < walk.strips && tile_r < walk.tiles && walk.strips <= 32'(COLUMN_LIMIT) &&
       walk.tiles <= 32'(ROW_LIMIT)));

  // and the walk ends with its last tile, at an abort or at the next start,
  // while the row walk rests
  walk_ends :
  assert property (@(posedge i_clk) !check || ((active_r ?
      (o_active && i_state_state == 2'(STATE_IDLE)) : i_state_strip_state == 2'(STATE_IDLE)) &&
      i_state_strip_state != 2'd3));

  // A walk leaves its setup within three cycles and then offers a tile in
  // every cycle until its last one is taken
  walk_runs :
  assert property (@(posedge i_clk) !check || !active_r ||
      ((i_state_strip_state == 2'(STATE_SETUP) && i_state_strip_step <= 2'd2) ||
       (i_state_strip_state == 2'(STATE_RUN) && o_valid)));

  // Generator state matches the reference
  state_follows :
  assert property (@(posedge i_clk) !check || !active_r ||
      (i_state_strip_up == (rotation_r == ROT_90) &&
       32'(i_state_strip_first) == walk.strip_first && 32'(i_state_strips) == walk.strips &&
       32'(i_state_tile_first) == walk.tile_first && 32'(i_state_tiles) == walk.tiles &&
       i_state_base_tile == base_r[AXI_ADDR_W-1:TILE_SHIFT] &&
       i_state_pitch_tiles == pitch_r && walk.src_ok &&
       base_r[TILE_SHIFT-1:0] == '0 &&
       32'(pitch_r) < PITCH_LIMIT && rotatable(
      fmt_r
  ) && (!CHROMA || two_plane(
      fmt_r
  )) && !(field_fetch_r && two_plane(
      fmt_r
  )) && (!CHROMA || !field_fetch_r) && crop_w_r != '0 && crop_h_r != '0 &&
      32'(crop_x_r) + (32'(crop_w_r) << field_fetch_r) <= COLUMN_LIMIT && 32'(crop_y_r) +
      32'(crop_h_r) <= ROW_LIMIT && (rotation_r == ROT_90 || rotation_r == ROT_270)));

  // Setup values, each from the step that has it on
  logic [1:0] step;

  assign step = (i_state_strip_state == 2'(STATE_RUN)) ? 2'd3 : i_state_strip_step;

  setup_follows :
  assert property (@(posedge i_clk) !check || !active_r ||
      ((i_state_strip_state != 2'(STATE_SETUP) || (strip_r == '0 && tile_r == '0)) &&
       (step < 2'd1 || i_state_tile_offset == TILE_ADDR_W'(ROW_BITS'(walk.tile_first) * PITCH_BITS'(
      i_state_pitch_tiles
  ))) && (step < 2'd2 || i_state_first_tile == tile_addr(
      walk.strip_first, walk.tile_first
  ))));

  // Walk counters and addresses of the running walk

  run_follows :
  assert property (@(posedge i_clk) !check || !active_r ||
      i_state_strip_state != 2'(STATE_RUN) ||
      (32'(i_state_tiles_left) == walk.tiles - tile_r &&
       32'(i_state_strips_left) == walk.strips - strip_r && i_state_tile == tile_addr(
      tx, ty
  ) && i_state_strip_tile == tile_addr(
      tx, walk.tile_first
  )));

endmodule
