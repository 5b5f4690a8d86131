// Address generator unit testbench: strip walk

module tb_fetch_agen
  import mdp_pkg::*;
;

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned WATCHDOG = 200000;

  typedef struct {
    int unsigned strip_first;
    int unsigned strips;
    int unsigned tile_first;
    int unsigned tiles;
    int tx_first;
    int tx_last;
    int ty_first;
    int ty_last;
  } plane_walk_t;

  logic                               clk;
  logic                               rst_n;
  layer_cfg_t                         cfg;
  logic                               start;
  logic                               abort;
  logic        [1:0]                  take;
  logic        [1:0]                  valid;
  logic        [1:0]                  active;
  logic        [1:0][BEAT_ADDR_W-1:0] beat_addr;
  logic        [1:0][            2:0] beats;

  int unsigned                        seed;
  int unsigned                        frames;
  int unsigned                        frame;
  int unsigned                        errors;
  int unsigned                        checked;
  int unsigned                        expected      [2][$];
  int                                 take_pct;
  logic                               rotated_frame;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Luma and chroma generators of one layer
  for (genvar p = 0; p < 2; p++) begin : g_plane
    mdp_fetch_agen #(
        .CHROMA(p == 1)
    ) u_agen (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_cfg      (cfg),
        .i_start    (start),
        .i_walk     (start),
        .i_field    (1'b0),
        .i_abort    (abort),
        .o_valid    (valid[p]),
        .o_beat_addr(beat_addr[p]),
        .o_beats    (beats[p]),
        .i_take     (take[p]),
        .o_active   (active[p])
    );
  end

  function automatic int floor_half(input int value);
    return value >>> 1;
  endfunction

  function automatic int tile_rows(input fmt_e fmt, input int plane);
    if (plane == 1) begin
      return (fmt == FMT_P010) ? 16 : 32;
    end
    unique case (fmt)
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_P010: return 32;
      FMT_INDEX8, FMT_NV12, FMT_NV21: return 64;
      default: return 16;
    endcase
  endfunction

  function automatic int floor_div(input int value, input int divisor);
    int quotient;
    quotient = value / divisor;
    if (value < 0 && quotient * divisor != value) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic int abs_int(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Rotated image, strip walk and window of tiles of one plane, as the
  // sections Rotated image, Strip walk and Fetch give them
  function automatic plane_walk_t walk_of(input layer_cfg_t c, input int plane);
    plane_walk_t w;
    int n_c, y_b, x_r, c_90, c_270, vx, vy, vw, vh;
    int l0, l1, k0, k1, f, g, h, e, col0, col1, row0, row1, t;
    int x_min, x_max, y_min, y_max;
    n_c = c.field_fetch ? 2 * int'(c.crop_w) : int'(c.crop_w);
    y_b = int'(c.crop_y) + int'(c.crop_h) - 1;
    x_r = int'(c.crop_x) + n_c - 1;
    c_90 = y_b | 1;
    c_270 = x_r | 1;
    vx = (c.rotation == ROT_90) ? c_90 - y_b : int'(c.crop_y) % 2;
    vy = (c.rotation == ROT_90) ? int'(c.crop_x) % 2 : c_270 - x_r;
    vw = int'(c.crop_h);
    vh = int'(c.crop_w);
    if (plane == 1) begin
      l0 = int'(c.src_y) / 2;
      l1 = min_int((int'(c.src_y) + int'(c.src_h)) / 2, (vy + vh - 1) / 2);
      k0 = int'(c.src_x) / 2;
      k1 = min_int((int'(c.src_x) + int'(c.src_w)) / 2, (vx + vw - 1) / 2);
      f  = int'(c.crop_x) / 2;
      g  = (c_270 - 1) / 2;
      h  = (c_90 - 1) / 2;
      e  = int'(c.crop_y) / 2;
    end else begin
      l0 = int'(c.src_y);
      l1 = int'(c.src_y) + (c.field_fetch ? 2 : 1) * int'(c.src_h) - 1;
      k0 = int'(c.src_x);
      k1 = int'(c.src_x) + int'(c.src_w) - 1;
      f  = int'(c.crop_x) - vy;
      g  = c_270;
      h  = c_90;
      e  = int'(c.crop_y) - vx;
    end
    if (c.rotation == ROT_90) begin
      col0 = l0 + f;
      col1 = l1 + f;
      row0 = h - k0;
      row1 = h - k1;
    end else begin
      col0 = g - l0;
      col1 = g - l1;
      row0 = k0 + e;
      row1 = k1 + e;
    end
    t = tile_rows(c.fmt, plane);
    w.strip_first = floor_half(col0);
    w.strips = abs_int(floor_half(col1) - floor_half(col0)) + 1;
    w.tile_first = floor_div(row0, t);
    w.tiles = abs_int(floor_div(row1, t) - floor_div(row0, t)) + 1;
    x_min = int'(c.crop_x);
    x_max = int'(c.crop_x) + n_c - 1;
    y_min = int'(c.crop_y);
    y_max = y_b;
    if (plane == 1) begin
      x_min = floor_half(x_min);
      x_max = floor_half(x_max);
      y_min = floor_half(y_min);
      y_max = floor_half(y_max);
    end
    w.tx_first = floor_half(x_min);
    w.tx_last  = floor_half(x_max);
    w.ty_first = floor_div(y_min, t);
    w.ty_last  = floor_div(y_max, t);
    return w;
  endfunction

  // Pick a random rotated layer whose source lies inside R's crop
  function automatic layer_cfg_t random_layer();
    layer_cfg_t c;
    fmt_e formats[12];
    int vx, vy, vw, vh, n_c, x_r, y_b, lines, d;
    plane_walk_t w;
    formats = '{
        FMT_ARGB8888,
        FMT_ABGR8888,
        FMT_RGBA8888,
        FMT_BGRA8888,
        FMT_RGB565,
        FMT_ARGB1555,
        FMT_ARGB4444,
        FMT_ARGB2101010,
        FMT_INDEX8,
        FMT_NV12,
        FMT_NV21,
        FMT_P010
    };
    c = '0;
    c.owner = OWNER_OUT0;
    c.vis = 1'b1;
    c.fmt = formats[$urandom_range(11)];
    c.rotation = $urandom_range(1) ? ROT_90 : ROT_270;
    c.field_fetch = !(c.fmt inside {FMT_NV12, FMT_NV21, FMT_P010}) && ($urandom_range(3) == 0);
    c.crop_x = COORD_W'($urandom_range(300));
    c.crop_y = COORD_W'($urandom_range(300));
    c.crop_w = COORD_W'($urandom_range(($urandom_range(3) == 0) ? 4 : 200, 1));
    c.crop_h = COORD_W'($urandom_range(($urandom_range(3) == 0) ? 4 : 300, 1));
    n_c = c.field_fetch ? 2 * int'(c.crop_w) : int'(c.crop_w);
    y_b = int'(c.crop_y) + int'(c.crop_h) - 1;
    x_r = int'(c.crop_x) + n_c - 1;
    vx = (c.rotation == ROT_90) ? (y_b | 1) - y_b : int'(c.crop_y) % 2;
    vy = (c.rotation == ROT_90) ? int'(c.crop_x) % 2 : (x_r | 1) - x_r;
    vw = int'(c.crop_h);
    vh = int'(c.crop_w);
    c.src_x = COORD_W'(vx + $urandom_range(vw - 1));
    c.src_w = COORD_W'($urandom_range(vx + vw - int'(c.src_x), 1));
    if (c.field_fetch) begin
      d = $urandom_range(vh - 1);
      c.src_y = COORD_W'(vy + 2 * d);
      c.src_h = COORD_W'($urandom_range(vh - d, 1));
    end else begin
      c.src_y = COORD_W'(vy + $urandom_range(vh - 1));
      c.src_h = COORD_W'($urandom_range(vy + vh - int'(c.src_y), 1));
    end
    lines = 0;
    for (int p = 0; p < 2; p++) begin
      w = walk_of(c, p);
      c.walk[p].strip_first = COORD_W'(w.strip_first);
      c.walk[p].strips = COORD_W'(w.strips);
      c.walk[p].tile_first = COORD_W'(w.tile_first);
      c.walk[p].tiles = COORD_W'(w.tiles);
      lines = (w.tx_last + 1 > lines) ? w.tx_last + 1 : lines;
    end
    if (!(c.fmt inside {FMT_NV12, FMT_NV21, FMT_P010})) begin
      c.walk[1] = '0;
    end
    c.base0  = AXI_ADDR_W'($urandom_range(32'h01ff_ffff)) << $clog2(TILE_BYTES);
    c.base1  = AXI_ADDR_W'($urandom_range(32'h01ff_ffff)) << $clog2(TILE_BYTES);
    c.pitch0 = PITCH_W'(lines + $urandom_range(4));
    c.pitch1 = PITCH_W'(lines + $urandom_range(4));
    return c;
  endfunction

  // Queue the expected tiles of each used plane, strip by strip
  task automatic expect_walk(input layer_cfg_t c);
    plane_walk_t w;
    int tx, ty;
    logic [AXI_ADDR_W-1:0] base;
    logic [PITCH_W-1:0] pitch;
    for (int p = 0; p < 2; p++) begin
      expected[p].delete();
      if (c.rotation == ROT_NONE || (p == 1 && !(c.fmt inside {FMT_NV12, FMT_NV21, FMT_P010}))) begin
        continue;
      end
      w = walk_of(c, p);
      base = (p == 1) ? c.base1 : c.base0;
      pitch = (p == 1) ? c.pitch1 : c.pitch0;
      for (int s = 0; s < int'(w.strips); s++) begin
        for (int t = 0; t < int'(w.tiles); t++) begin
          tx = (c.rotation == ROT_90) ? int'(w.strip_first) + s : int'(w.strip_first) - s;
          ty = (c.rotation == ROT_90) ? int'(w.tile_first) - t : int'(w.tile_first) + t;
          if (tx < w.tx_first || tx > w.tx_last || ty < w.ty_first || ty > w.ty_last) begin
            $display(
                "FAIL: frame %0d plane %0d tile (%0d, %0d) outside window x %0d..%0d y %0d..%0d",
                frame, p, tx, ty, w.tx_first, w.tx_last, w.ty_first, w.ty_last);
            errors++;
          end
          expected[p].push_back(
              base + AXI_ADDR_W'(ty) * AXI_ADDR_W'(pitch) * TILE_BYTES + AXI_ADDR_W'(tx) * TILE_BYTES);
        end
      end
    end
  endtask

  // Take tiles at random and compare each with the next expected one
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (take[p] && rotated_frame) begin
          checked++;
          if (expected[p].size() == 0) begin
            $display("FAIL: frame %0d plane %0d burst %08x after its last tile", frame, p, {
                     beat_addr[p], BEAT_SHIFT'(0)});
            errors++;
          end else begin
            if ({beat_addr[p], BEAT_SHIFT'(0)} != expected[p][0] || beats[p] != 3'd4) begin
              $display("FAIL: frame %0d plane %0d burst %08x of %0d beats, expected %08x of 4",
                       frame, p, {beat_addr[p], BEAT_SHIFT'(0)}, beats[p], expected[p][0]);
              errors++;
            end
            void'(expected[p].pop_front());
          end
        end
      end
    end
  end

  // Draw the take enables between clock edges, so that each is stable
  logic [1:0] take_enable;

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) begin
      take_enable[p] <= $urandom_range(99) < take_pct;
    end
  end

  // No take in the cycle of a start, as in the fetch's arbiter
  assign take = valid & take_enable & {2{!start}};

  // Drive the start and the abort between clock edges. A frame that is cut
  // returns at once, and the next start ends its walk.
  task automatic run_frame(input layer_cfg_t c, input int abort_after, input int cut_after);
    int cycles;
    @(negedge clk);
    expect_walk(c);
    rotated_frame = c.rotation != ROT_NONE;
    cfg = c;
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 0;
    while ((active != '0) && cycles < WATCHDOG) begin
      if (cut_after >= 0 && cycles == cut_after) begin
        return;
      end
      if (abort_after >= 0 && cycles == abort_after) begin
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        for (int p = 0; p < 2; p++) begin
          expected[p].delete();
        end
      end else begin
        @(negedge clk);
      end
      cycles++;
    end
    if (active != '0) begin
      $display("FAIL: frame %0d did not end within %0d cycles", frame, WATCHDOG);
      errors++;
    end
    for (int p = 0; p < 2; p++) begin
      if (expected[p].size() != 0) begin
        $display("FAIL: frame %0d plane %0d ended with %0d tiles not issued", frame, p,
                 expected[p].size());
        errors++;
      end
    end
    @(negedge clk);
    if (valid != '0) begin
      $display("FAIL: frame %0d offers a burst after its walk", frame);
      errors++;
    end
  endtask

  // Turn a layer into an unrotated one whose source lies inside its crop
  function automatic layer_cfg_t unrotated(input layer_cfg_t rotated_layer);
    layer_cfg_t c;
    int d;
    c = rotated_layer;
    c.rotation = ROT_NONE;
    c.walk = '0;
    c.src_x = COORD_W'(int'(c.crop_x) + $urandom_range(int'(c.crop_w) - 1));
    c.src_w = COORD_W'($urandom_range(int'(c.crop_x) + int'(c.crop_w) - int'(c.src_x), 1));
    if (c.field_fetch) begin
      d = $urandom_range(int'(c.crop_h) - 1);
      c.src_y = COORD_W'(int'(c.crop_y) + 2 * d);
      c.src_h = COORD_W'($urandom_range(int'(c.crop_h) - d, 1));
    end else begin
      c.src_y = COORD_W'(int'(c.crop_y) + $urandom_range(int'(c.crop_h) - 1));
      c.src_h = COORD_W'($urandom_range(int'(c.crop_y) + int'(c.crop_h) - int'(c.src_y), 1));
    end
    c.pitch0 = PITCH_W'(((int'(c.crop_x) + int'(c.crop_w)) * 4 + TILE_BYTES) & ~(TILE_BYTES - 1));
    c.pitch1 = c.pitch0;
    return c;
  endfunction

  initial begin
    layer_cfg_t c;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 200;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    cfg = '0;
    take_pct = 100;
    rotated_frame = 1'b0;
    errors = 0;
    checked = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned f = 0; f < frames; f++) begin
      frame = f;
      c = random_layer();
      if ($urandom_range(7) == 0) begin
        c = unrotated(c);
      end
      take_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 10);
      unique case ($urandom_range(
          9
      ))
        0: run_frame(c, int'($urandom_range(40)), -1);
        1: run_frame(c, -1, int'($urandom_range(40)));
        default: run_frame(c, -1, -1);
      endcase
      if (f % 50 == 49) begin
        $display("fetch: %0d frames, %0d tiles checked", f + 1, checked);
      end
    end
    if (checked == 0) begin
      $display("FAIL: no tile was checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: %0d frames, %0d tiles", frames, checked);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
