// Graphics layer testbench

module tb_layer;
  import mdp_pkg::*;
  import tb_layer_pkg::*;

  localparam int HIT_NONE = 0;
  localparam int HIT_AT_BEAT = 1;
  localparam int HIT_AT_CYCLE = 2;
  localparam int HIT_WITH_START = 3;
  localparam int SURFACE_BASE = 32'h4000_0000;

  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b0;
  logic                                                start = 1'b0;
  logic                                                field = 1'b0;
  logic                                                hit = 1'b0;
  layer_cfg_t                                          cfg;
  logic                                                pb_valid = 1'b0;
  logic         [PBUF_GRANT_WORDS-1:0]                 pb_wvalid = '0;
  logic         [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] pb_data;
  logic                                                pb_room;
  clut_wr_t                                            clut_wr = '0;
  logic                                                out_valid;
  logic                                                out_ready;
  beat_t                                               out_beat;

  int unsigned                                         gap_percent = 0;
  logic         [      AXI_DATA_W-1:0]                 words               [           $];
  logic         [      AXI_DATA_W-1:0]                 next_words          [           $];
  int                                                  push_count = 0;
  logic         [          CLUT_W-1:0]                 clut                [  CLUT_DEPTH];
  byte unsigned                                        surface             [          ];
  int                                                  frames = 0;
  bit                                                  start_now = 1'b0;
  int                                                  hits = 0;
  longint                                              words_pushed = 0;
  int                                                  format_frames       [FMT_INDEX8+1];
  rot_e                                                rotation = ROT_NONE;

  always #1 clk = ~clk;

  mdp_layer #(
      .LAYER_INDEX(LAYER_G0),
      .IS_VIDEO   (1'b0)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_start    (start),
      .i_field    (field),
      .i_hit      (hit),
      .i_pb_valid (pb_valid),
      .i_pb_wvalid(pb_wvalid),
      .i_pb_data  (pb_data),
      .o_pb_room  (pb_room),
      .i_clut_wr  (clut_wr),
      .i_scoef_wr ('0),
      .o_valid    (out_valid),
      .i_ready    (out_ready),
      .o_beat     (out_beat)
  );

  tb_layer_sink u_sink (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .hit  (hit),
      .valid(out_valid),
      .ready(out_ready),
      .beat (out_beat)
  );

  function automatic logic [AXI_DATA_W-1:0] random_word();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) value[32*i+:32] = random32();
    return value;
  endfunction

  // Push words while room is offered
  // The push is decided in the cycle from the room of that cycle, as the
  // contract allows. Words of the old frame may still be pushed in the cycle
  // of a start, and none after it or after a hit.
  always @(negedge clk) begin
    pb_valid   = 1'b0;
    pb_wvalid  = PBUF_GRANT_WORDS'(random32());
    pb_data    = {random_word(), random_word()};
    push_count = 0;
    if (rst_n && pb_room && words.size() > 0 && !chance(gap_percent)) begin
      push_count = (words.size() >= 2 && chance(50)) ? 2 : 1;
      pb_valid   = 1'b1;
      pb_wvalid  = (push_count == 2) ? 2'b11 : 2'b01;
      pb_data[0] = words[0];
      if (push_count == 2) pb_data[1] = words[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      repeat (push_count) begin
        void'(words.pop_front());
        words_pushed++;
      end
      if (start) words = next_words;
      else if (hit) words.delete();
    end
  end

  // Bytes per pixel of the graphics formats
  function automatic int bytes_per_pixel(fmt_e fmt);
    case (fmt)
      FMT_RGB888: return 3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: return 2;
      FMT_INDEX8: return 1;
      default: return 4;
    endcase
  endfunction

  // Decode one surface pixel
  function automatic pix_t decode_pixel(fmt_e fmt, int offset);
    int unsigned value;
    int unsigned a;
    int unsigned r;
    int unsigned g;
    int unsigned b;
    pix_t pix;
    value = 0;
    for (int i = bytes_per_pixel(fmt) - 1; i >= 0; i--) value = (value << 8) | surface[offset+i];
    case (fmt)
      FMT_ARGB8888: begin
        a = value[31:24];
        r = value[23:16];
        g = value[15:8];
        b = value[7:0];
      end
      FMT_ABGR8888: begin
        a = value[31:24];
        b = value[23:16];
        g = value[15:8];
        r = value[7:0];
      end
      FMT_RGBA8888: begin
        r = value[31:24];
        g = value[23:16];
        b = value[15:8];
        a = value[7:0];
      end
      FMT_BGRA8888: begin
        b = value[31:24];
        g = value[23:16];
        r = value[15:8];
        a = value[7:0];
      end
      FMT_RGB888: begin
        r = value[23:16];
        g = value[15:8];
        b = value[7:0];
      end
      FMT_RGB565: begin
        r = value[15:11];
        g = value[10:5];
        b = value[4:0];
      end
      FMT_ARGB1555: begin
        a = value[15];
        r = value[14:10];
        g = value[9:5];
        b = value[4:0];
      end
      FMT_ARGB4444: begin
        a = value[15:12];
        r = value[11:8];
        g = value[7:4];
        b = value[3:0];
      end
      FMT_ARGB2101010: begin
        a = value[31:30];
        r = value[29:20];
        g = value[19:10];
        b = value[9:0];
      end
      default: begin
        r = clut[value[7:0]][23:16];
        g = clut[value[7:0]][15:8];
        b = clut[value[7:0]][7:0];
      end
    endcase
    pix.a = COMP_W'(COMP_MAX);
    case (fmt)
      FMT_ARGB8888, FMT_ABGR8888, FMT_RGBA8888, FMT_BGRA8888: begin
        pix.a  = expand_bits(a, 8);
        pix.c0 = expand_bits(r, 8);
        pix.c1 = expand_bits(g, 8);
        pix.c2 = expand_bits(b, 8);
      end
      FMT_RGB565: begin
        pix.c0 = expand_bits(r, 5);
        pix.c1 = expand_bits(g, 6);
        pix.c2 = expand_bits(b, 5);
      end
      FMT_ARGB1555: begin
        pix.a  = expand_bits(a, 1);
        pix.c0 = expand_bits(r, 5);
        pix.c1 = expand_bits(g, 5);
        pix.c2 = expand_bits(b, 5);
      end
      FMT_ARGB4444: begin
        pix.a  = expand_bits(a, 4);
        pix.c0 = expand_bits(r, 4);
        pix.c1 = expand_bits(g, 4);
        pix.c2 = expand_bits(b, 4);
      end
      FMT_ARGB2101010: begin
        pix.a  = expand_bits(a, 2);
        pix.c0 = expand_bits(r, 10);
        pix.c1 = expand_bits(g, 10);
        pix.c2 = expand_bits(b, 10);
      end
      default: begin
        pix.c0 = expand_bits(r, 8);
        pix.c1 = expand_bits(g, 8);
        pix.c2 = expand_bits(b, 8);
      end
    endcase
    return pix;
  endfunction

  // Load the active CLUT as the copy sequencer does
  task automatic write_clut();
    for (int i = 0; i < CLUT_DEPTH; i++) begin
      @(negedge clk);
      clut_wr.we = 1'b1;
      clut_wr.addr = CLUT_AW'(i);
      clut_wr.data = CLUT_W'(random32());
      clut[i] = clut_wr.data;
    end
    @(negedge clk);
    clut_wr = '0;
    note_case("clut_load");
  endtask

  // Apply a reset
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Build a layer and its surface
  // The window has the crop size, as without scaling, and the pitch holds
  // the crop's last byte plus a little slack.
  task automatic build_layer(window_t w, fmt_e fmt, owner_e owner, ref layer_cfg_t layer,
                             ref pix_t pixels[], ref logic [AXI_DATA_W-1:0] row_words[$]);
    int bpp;
    int crop_x;
    int crop_y;
    int pitch;
    int rows;
    int width;
    int height;

    bpp = bytes_per_pixel(fmt);
    crop_x = chance(30) ? 0 : between(0, 70);
    crop_y = between(0, 3);
    pitch = 32 * (((crop_x + w.win_w) * bpp + 31) / 32 + between(0, 2));
    rows = crop_y + w.win_h;
    surface = new[pitch * rows];
    foreach (surface[i]) surface[i] = 8'(random32());

    layer = '0;
    layer.owner = owner;
    layer.zorder = 2'(random32());
    layer.alpha_mode = ALPHA_GLOBAL;
    layer.premult = chance(50);
    layer.global_alpha = ALPHA_REG_W'(random32());
    layer.fmt = fmt;
    layer.base0 = AXI_ADDR_W'(SURFACE_BASE + 32 * between(0, 4096));
    layer.pitch0 = PITCH_W'(pitch);
    layer.crop_x = COORD_W'(crop_x);
    layer.crop_y = COORD_W'(crop_y);
    layer.crop_w = COORD_W'(w.win_w);
    layer.crop_h = COORD_W'(w.win_h);
    layer.vcrop_x = layer.crop_x;
    layer.vcrop_y = layer.crop_y;
    layer.vcrop_w = layer.crop_w;
    layer.vcrop_h = layer.crop_h;
    layer.win_x = COORD_W'(w.win_x);
    layer.win_y = COORD_W'(w.win_y);
    layer.win_w = COORD_W'(w.win_w);
    layer.win_h = COORD_W'(w.win_h);
    layer.fill_color = PORT_PIX_W'({random32(), random32()});
    layer.hstep = STEP_W'(1 << STEP_FRAC_W);
    layer.vstep = STEP_W'(1 << STEP_FRAC_W);
    layer.ring[0].size = 1;
    layer.ring[0].high = 4;
    layer.vis = w.vis;
    layer.vis_x0 = COORD_W'(w.vis_x0);
    layer.vis_x1 = COORD_W'(w.vis_x1);
    layer.vis_y0 = COORD_W'(w.vis_y0);
    layer.vis_y1 = COORD_W'(w.vis_y1);

    // Source rectangle of the visible part
    width = window_width(w);
    height = window_height(w);
    layer.src_x = COORD_W'(crop_x + w.j0);
    layer.src_y = COORD_W'(crop_y + w.i0);
    layer.src_w = COORD_W'(width);
    layer.src_h = COORD_W'(height);

    // Expected pixels and the words the fetch delivers
    pixels = new[width * height];
    row_words.delete();
    for (int r = 0; r < height; r++) begin
      int y;
      int first;
      int last;
      y = crop_y + w.i0 + r;
      for (int c = 0; c < width; c++) begin
        pixels[r*width+c] = decode_pixel(fmt, y * pitch + (crop_x + w.j0 + c) * bpp);
      end
      first = (y * pitch + (crop_x + w.j0) * bpp) / 32;
      last  = (y * pitch + (crop_x + w.j0 + width) * bpp - 1) / 32;
      for (int k = first; k <= last; k++) begin
        logic [AXI_DATA_W-1:0] word;
        for (int i = 0; i < 32; i++) word[8*i+:8] = surface[32*k+i];
        row_words.push_back(word);
      end
    end
  endtask

  // Build a rotated layer on a tiled surface
  // The window has R's crop size. The expected pixels come from the surface
  // pixel of each pixel of R and the tile address of that pixel, and the
  // words from the strip walk and the passes over it.
  task automatic build_rotated_layer(window_t w, fmt_e fmt, owner_e owner, ref layer_cfg_t layer,
                                     ref pix_t pixels[], ref logic [AXI_DATA_W-1:0] row_words[$]);
    int element;
    int tile_rows;
    int crop_x;
    int crop_y;
    int crop_w;
    int crop_h;
    int bottom;
    int right;
    int odd_bottom;
    int odd_right;
    int vcrop_x;
    int vcrop_y;
    int pitch;
    int width;
    int height;
    int first_row;
    int last_row;
    int first_column;
    int last_column;
    int head;
    int tail;
    int tiles;

    // Size the crop from the window and find R's crop
    element = bytes_per_pixel(fmt);
    tile_rows = TILE_COLUMN_BYTES / element;
    crop_x = between(0, 70);
    crop_y = chance(30) ? tile_rows * between(0, 2) + between(0, 1) : between(0, 150);
    crop_w = w.win_h;
    crop_h = w.win_w;
    bottom = crop_y + crop_h - 1;
    right = crop_x + crop_w - 1;
    odd_bottom = bottom | 1;
    odd_right = right | 1;
    if (rotation == ROT_90) begin
      vcrop_x = odd_bottom - bottom;
      vcrop_y = crop_x % 2;
    end else begin
      vcrop_x = crop_y % 2;
      vcrop_y = odd_right - right;
    end

    // Fill the tiled surface
    pitch   = TILE_BYTES * (right / 2 + 1 + between(0, 1));
    surface = new[pitch * (bottom / tile_rows + 1)];
    foreach (surface[i]) surface[i] = 8'(random32());

    layer = '0;
    layer.owner = owner;
    layer.zorder = 2'(random32());
    layer.alpha_mode = ALPHA_GLOBAL;
    layer.premult = chance(50);
    layer.global_alpha = ALPHA_REG_W'(random32());
    layer.fmt = fmt;
    layer.rotation = rotation;
    layer.base0 = AXI_ADDR_W'(SURFACE_BASE + TILE_BYTES * between(0, 1024));
    layer.pitch0 = PITCH_W'(pitch);
    layer.crop_x = COORD_W'(crop_x);
    layer.crop_y = COORD_W'(crop_y);
    layer.crop_w = COORD_W'(crop_w);
    layer.crop_h = COORD_W'(crop_h);
    layer.vcrop_x = COORD_W'(vcrop_x);
    layer.vcrop_y = COORD_W'(vcrop_y);
    layer.vcrop_w = COORD_W'(crop_h);
    layer.vcrop_h = COORD_W'(crop_w);
    layer.win_x = COORD_W'(w.win_x);
    layer.win_y = COORD_W'(w.win_y);
    layer.win_w = COORD_W'(w.win_w);
    layer.win_h = COORD_W'(w.win_h);
    layer.fill_color = PORT_PIX_W'({random32(), random32()});
    layer.hstep = STEP_W'(1 << STEP_FRAC_W);
    layer.vstep = STEP_W'(1 << STEP_FRAC_W);
    layer.ring[0].size = 1;
    layer.ring[0].high = 4;
    layer.vis = w.vis;
    layer.vis_x0 = COORD_W'(w.vis_x0);
    layer.vis_x1 = COORD_W'(w.vis_x1);
    layer.vis_y0 = COORD_W'(w.vis_y0);
    layer.vis_y1 = COORD_W'(w.vis_y1);

    // Source rectangle of the visible part, in R
    width = window_width(w);
    height = window_height(w);
    layer.src_x = COORD_W'(vcrop_x + w.j0);
    layer.src_y = COORD_W'(vcrop_y + w.i0);
    layer.src_w = COORD_W'(width);
    layer.src_h = COORD_W'(height);

    // Expected pixels of R
    pixels = new[width * height];
    for (int r = 0; r < height; r++) begin
      for (int c = 0; c < width; c++) begin
        int x;
        int y;
        if (rotation == ROT_90) begin
          x = vcrop_y + w.i0 + r + crop_x - vcrop_y;
          y = odd_bottom - (vcrop_x + w.j0 + c);
        end else begin
          x = odd_right - (vcrop_y + w.i0 + r);
          y = vcrop_x + w.j0 + c + crop_y - vcrop_x;
        end
        pixels[r*width+c] = decode_pixel(fmt, tile_address(x, y, element, pitch));
      end
    end

    // Strip walk of the source rectangle
    row_words.delete();
    if (height == 0) return;
    first_column = walk_column(int'(layer.src_y), crop_x, vcrop_y, odd_right);
    last_column = walk_column(int'(layer.src_y) + height - 1, crop_x, vcrop_y, odd_right);
    first_row = walk_row(int'(layer.src_x), crop_y, vcrop_x, odd_bottom);
    last_row = walk_row(int'(layer.src_x) + width - 1, crop_y, vcrop_x, odd_bottom);
    if (rotation == ROT_90) begin
      head = (tile_rows - 1 - first_row % tile_rows) * element;
      tail = (last_row % tile_rows) * element;
      layer.walk[0].line_first = first_column % 2 == 1;
    end else begin
      head = (first_row % tile_rows) * element;
      tail = (tile_rows - 1 - last_row % tile_rows) * element;
      layer.walk[0].line_first = first_column % 2 == 0;
    end
    tiles = abs_int(last_row / tile_rows - first_row / tile_rows) + 1;
    layer.walk[0].strip_first = COORD_W'(first_column / 2);
    layer.walk[0].strips = COORD_W'(abs_int(last_column / 2 - first_column / 2) + 1);
    layer.walk[0].tile_first = COORD_W'(first_row / tile_rows);
    layer.walk[0].tiles = COORD_W'(tiles);
    layer.walk[0].lines = COORD_W'(height);
    layer.walk[0].head = TILE_OFFSET_W'(head);
    layer.walk[0].tail = TILE_OFFSET_W'(tail);
    note_case($sformatf("rot_%0d", rotation == ROT_90 ? 90 : 270));
    if (tiles == 1) note_case("one_tile");
    if (head >= AXI_BEAT_BYTES) note_case("head_word_dropped");
    if (tail >= AXI_BEAT_BYTES) note_case("tail_word_dropped");

    // Passes: the line's column from each tile of its strip in walk order
    for (int line = int'(layer.src_y); line < int'(layer.src_y) + height; line++) begin
      byte unsigned pass[$];
      int x;
      x = walk_column(line, crop_x, vcrop_y, odd_right);
      for (int k = 0; k < tiles; k++) begin
        int tile_row;
        int start;
        tile_row = first_row / tile_rows + (rotation == ROT_90 ? -k : k);
        start = tile_row * pitch + x / 2 * TILE_BYTES + x % 2 * TILE_COLUMN_BYTES;
        for (int i = 0; i < tile_rows; i++) begin
          int source;
          source = (rotation == ROT_90) ? tile_rows - 1 - i : i;
          for (int b = 0; b < element; b++) pass.push_back(surface[start+source*element+b]);
        end
      end
      for (int k = head / AXI_BEAT_BYTES; k <= (pass.size() - tail - 1) / AXI_BEAT_BYTES; k++) begin
        logic [AXI_DATA_W-1:0] word;
        for (int i = 0; i < AXI_BEAT_BYTES; i++) word[8*i+:8] = pass[AXI_BEAT_BYTES*k+i];
        row_words.push_back(word);
      end
    end
  endtask

  // Byte of surface pixel (x, y) in a tiled plane
  function automatic int tile_address(int x, int y, int element, int pitch);
    int tile_rows;
    tile_rows = TILE_COLUMN_BYTES / element;
    return y / tile_rows * pitch + x / 2 * TILE_BYTES + x % 2 * TILE_COLUMN_BYTES +
        y % tile_rows * element;
  endfunction

  // Plane column of a line and plane row of a sample position
  function automatic int walk_column(int line, int crop_x, int vcrop_y, int odd_right);
    return (rotation == ROT_90) ? line + crop_x - vcrop_y : odd_right - line;
  endfunction

  function automatic int walk_row(int sample, int crop_y, int vcrop_x, int odd_bottom);
    return (rotation == ROT_90) ? odd_bottom - sample : sample + crop_y - vcrop_x;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Run one frame
  // The frame ends when every beat has been checked and every word taken, or
  // early when stop_beat beats have been taken.
  task automatic run_frame(window_t w, fmt_e fmt, owner_e owner, int hit_mode, int hit_arg,
                           int stop_beat);
    layer_cfg_t layer;
    pix_t pixels[];
    logic [AXI_DATA_W-1:0] row_words[$];
    beat_t screen[$];
    int timeout;
    longint cycles;
    bit hit_done;
    bit shown;

    if (rotation == ROT_NONE) begin
      build_layer(w, fmt, owner, layer, pixels, row_words);
    end else begin
      build_rotated_layer(w, fmt, owner, layer, pixels, row_words);
    end
    shown = w.vis && owner != OWNER_NONE;
    cover_window(w, owner != OWNER_NONE);
    if (shown) note_case($sformatf("fmt_%0d", fmt));
    screen.delete();
    next_words.delete();
    if (shown) begin
      screen_beats(w, pixels, layer.premult, screen);
      next_words = row_words;
    end

    // Start the frame
    if (!start_now) @(negedge clk);
    start_now = 1'b0;
    u_sink.prepare_frame(screen, fill_pixel(layer.fill_color));
    cfg   = layer;
    field = chance(50);
    start = 1'b1;
    hit   = (hit_mode == HIT_WITH_START);
    @(negedge clk);
    start = 1'b0;
    hit   = 1'b0;
    frames++;
    format_frames[fmt]++;

    // Wait for the window, pulsing the hit on the way
    timeout  = 400 + 60 * (screen.size() + next_words.size() + 1);
    cycles   = 0;
    hit_done = 1'b0;
    while (!(u_sink.frame_done() && words.size() == 0)) begin
      hit = 1'b0;
      if (stop_beat >= 0 && u_sink.index >= stop_beat) return;
      if (!hit_done && ((hit_mode == HIT_AT_BEAT && u_sink.index >= hit_arg) ||
                        (hit_mode == HIT_AT_CYCLE && cycles >= hit_arg))) begin
        hit = 1'b1;
        hit_done = 1'b1;
        hits++;
      end
      @(negedge clk);
      cycles++;
      if (cycles > timeout) begin
        u_sink.fail($sformatf(
                    "frame timed out: fmt %0d window %0d,%0d %0dx%0d, %0d of %0d beats, %0d words left",
                    fmt,
                    w.win_x,
                    w.win_y,
                    w.win_w,
                    w.win_h,
                    u_sink.index,
                    screen.size(),
                    words.size()
                    ));
        break;
      end
    end
    hit = 1'b0;

    // Hit after the window
    if ((hit_mode == HIT_AT_BEAT || hit_mode == HIT_AT_CYCLE) && !hit_done) begin
      hit = 1'b1;
      hits++;
      @(negedge clk);
      hit = 1'b0;
    end

    // Idle a little
    repeat (between(0, 4)) @(negedge clk);
  endtask

  function automatic window_t random_screen_window(int kind);
    int hact;
    int vact;
    if (chance(2)) begin
      hact = MAX_LINE_PIXELS;
      vact = 1;
    end else begin
      hact = 2 * between(1, 40);
      vact = between(1, 5);
    end
    return pick_window(kind, hact, vact);
  endfunction

  function automatic void random_rates();
    int choice;
    choice = between(0, 3);
    gap_percent = (choice == 0) ? 0 : (choice == 1) ? 20 : (choice == 2) ? 50 : 80;
    choice = between(0, 3);
    u_sink.ready_percent = (choice == 0) ? 100 : (choice == 1) ? 70 : (choice == 2) ? 40 : 15;
  endfunction

  function automatic owner_e random_owner();
    int choice;
    choice = between(0, 19);
    return (choice == 0) ? OWNER_NONE : (choice < 4) ? OWNER_WB : (choice < 12) ? OWNER_OUT0 :
        OWNER_OUT1;
  endfunction

  // Tests
  task automatic test_formats(int count);
    for (int n = 0; n < count; n++) begin
      fmt_e fmt;
      fmt = fmt_e'(n % (FMT_INDEX8 + 1));
      if (fmt == FMT_INDEX8 && chance(30)) write_clut();
      random_rates();
      run_frame(random_screen_window((n / (FMT_INDEX8 + 1)) % WINDOW_KINDS), fmt, random_owner(),
                HIT_NONE, 0, -1);
      if (n % 500 == 499) $display("tb_layer: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_clut(int count);
    for (int n = 0; n < count; n++) begin
      write_clut();
      random_rates();
      run_frame(random_screen_window(n % WINDOW_KINDS), FMT_INDEX8, OWNER_OUT0, HIT_NONE, 0, -1);
      run_frame(random_screen_window(10), FMT_INDEX8, OWNER_OUT1, HIT_NONE, 0, -1);
      if (n % 20 == 19) $display("tb_layer: %0d CLUT loads, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_hit(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      fmt_e fmt;
      int beats;
      w = random_screen_window(n % WINDOW_KINDS);
      fmt = fmt_e'(between(0, FMT_INDEX8));
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      if (n % 8 == 7) begin
        gap_percent = 0;
        u_sink.ready_percent = 100;
      end
      case (n % 5)
        0: run_frame(w, fmt, OWNER_OUT0, HIT_AT_BEAT, between(1, max_int(beats - 1, 1)), -1);
        1: run_frame(w, fmt, OWNER_OUT1, HIT_AT_BEAT, max_int(beats - 1, 0), -1);
        2: run_frame(w, fmt, OWNER_OUT0, HIT_AT_BEAT, 0, -1);
        3: run_frame(w, fmt, random_owner(), HIT_AT_CYCLE, between(0, 4 * beats + 4), -1);
        default: run_frame(w, fmt, OWNER_OUT0, HIT_AT_BEAT, beats, -1);
      endcase
      if (n % 500 == 499) $display("tb_layer: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_restart(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      fmt_e fmt;
      int beats;
      w = random_screen_window(n % WINDOW_KINDS);
      fmt = fmt_e'(between(0, FMT_INDEX8));
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      if (n % 10 == 3) begin
        run_frame(w, fmt, OWNER_OUT0, HIT_WITH_START, 0, -1);
      end else if (n % 10 == 6) begin
        run_frame(w, fmt, OWNER_OUT0, HIT_AT_BEAT, between(0, beats), between(0, beats));
      end else begin
        run_frame(w, fmt, OWNER_OUT0, HIT_NONE, 0, chance(70) ? between(0, beats) : -1);
      end
      if (n % 500 == 499) $display("tb_layer: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_reset(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      int beats;
      w = random_screen_window(n % WINDOW_KINDS);
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      run_frame(w, fmt_e'(between(0, FMT_INDEX8)), OWNER_OUT0,
                (n % 3 == 0) ? HIT_AT_BEAT : HIT_NONE, between(0, beats), between(0, beats));
      reset_dut(between(1, 3));

      // Start at once or after a pause, with nothing shown before the start
      if (chance(50)) start_now = 1'b1;
      else repeat (between(1, 6)) @(negedge clk);
      if (n % 500 == 499) $display("tb_layer: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  // Rotated layers of every rotatable format, with hits and restarts
  task automatic test_rotated(int count);
    fmt_e formats[$];
    for (int i = 0; i <= FMT_INDEX8; i++) begin
      if (fmt_e'(i) != FMT_RGB888) formats.push_back(fmt_e'(i));
    end
    for (int n = 0; n < count; n++) begin
      window_t w;
      fmt_e fmt;
      int beats;
      fmt = formats[n%formats.size()];
      rotation = (n / formats.size()) % 2 == 0 ? ROT_90 : ROT_270;
      if (fmt == FMT_INDEX8 && chance(30)) write_clut();
      // Keep R's width within the line, as the checker does
      do begin
        w = random_screen_window((n / (2 * formats.size())) % WINDOW_KINDS);
      end while (w.win_w > MAX_LINE_PIXELS);
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      case (n % 9)
        4: run_frame(w, fmt, OWNER_OUT0, HIT_AT_BEAT, between(0, beats), -1);
        7: run_frame(w, fmt, OWNER_OUT0, HIT_NONE, 0, between(0, beats));
        default: run_frame(w, fmt, random_owner(), HIT_NONE, 0, -1);
      endcase

      // Follow with an unrotated frame now and then
      if (n % 13 == 12) begin
        rotation = ROT_NONE;
        run_frame(random_screen_window(n % WINDOW_KINDS), fmt, OWNER_OUT1, HIT_NONE, 0, -1);
      end
      if (n % 500 == 499)
        $display("tb_layer: %0d rotated frames, %0d errors", n + 1, u_sink.errors);
    end
    rotation = ROT_NONE;
  endtask

  // Full lines at full rate
  // Records the cycles per beat of whole 3840-pixel rows with no push gaps
  // and no backpressure, for information.
  task automatic test_wide();
    gap_percent = 0;
    u_sink.ready_percent = 100;
    for (int n = 0; n <= FMT_INDEX8; n++) begin
      longint  begin_cycle;
      window_t w;
      w = derive_window(MAX_LINE_PIXELS, 2, (n % 2 == 0) ? 0 : -1, 0, MAX_LINE_PIXELS, 2);
      begin_cycle = u_sink.cycle;
      run_frame(w, fmt_e'(n), OWNER_OUT0, HIT_NONE, 0, -1);
      $display("tb_layer: format %0d, %0d beats in %0d cycles", n, u_sink.frame_beats(),
               u_sink.cycle - begin_cycle);
    end
    run_frame(derive_window(MAX_LINE_PIXELS, 2, 1, 0, MAX_LINE_PIXELS, 2), FMT_ARGB8888, OWNER_OUT0,
              HIT_AT_BEAT, 700, -1);
  endtask

  // Cases each test must meet
  function automatic void required_cases(string test, ref string names[$]);
    string formats[$];
    names.delete();
    for (int i = 0; i <= FMT_INDEX8; i++) formats.push_back($sformatf("fmt_%0d", i));
    case (test)
      "formats": begin
        names = '{
            "even_x",
            "odd_x",
            "width_1",
            "width_2",
            "width_3",
            "odd_width",
            "clip_left",
            "clip_right",
            "clip_top",
            "clip_bottom",
            "off_screen",
            "unowned"
        };
        names = {names, formats};
      end
      "clut": names = '{"fmt_9", "clut_load"};
      "hit": names = '{"even_x", "odd_x", "hit_mid_row", "hit_last_beat", "unowned"};
      "restart": names = '{"start_mid_frame", "hit_with_start", "hit_mid_row"};
      "reset": names = '{"reset_mid_frame"};
      "wide": names = formats;
      "rotated": begin
        names = '{
            "rot_90",
            "rot_270",
            "even_x",
            "odd_x",
            "width_1",
            "odd_width",
            "one_tile",
            "head_word_dropped",
            "tail_word_dropped",
            "clut_load",
            "start_mid_frame",
            "hit_mid_row"
        };
        foreach (formats[i]) begin
          if (formats[i] != "fmt_4") names.push_back(formats[i]);
        end
      end
      default: names = '{};
    endcase
  endfunction

  initial begin
    string test;
    string required[$];
    int missed;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "formats";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(longint'(seed));
    foreach (format_frames[i]) format_frames[i] = 0;
    foreach (clut[i]) clut[i] = '0;
    cfg = '0;
    $display("tb_layer: test %s seed %0d", test, seed);
    reset_dut(3);
    write_clut();
    case (test)
      "formats": test_formats(5000);
      "clut": test_clut(100);
      "hit": test_hit(3000);
      "restart": test_restart(2500);
      "reset": test_reset(1500);
      "wide": test_wide();
      "rotated": test_rotated(3000);
      default: u_sink.fail($sformatf("unknown test %s", test));
    endcase
    repeat (10) @(negedge clk);
    required_cases(test, required);
    missed = missed_coverage(required);
    $display("tb_layer: %0d frames, %0d hits, %0d beats out (%0d fill), %0d words pushed", frames,
             hits, u_sink.beats_seen, u_sink.fill_beats, words_pushed);
    foreach (format_frames[i]) begin
      if (format_frames[i] > 0) $display("tb_layer: format %0d in %0d frames", i, format_frames[i]);
    end
    if (u_sink.errors == 0 && missed == 0 && frames > 0 && u_sink.beats_seen > 0) begin
      $display("PASS tb_layer %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("FAIL tb_layer %s seed %0d: %0d errors, %0d cases missed", test, seed,
               u_sink.errors, missed);
      $fatal(1);
    end
  end

endmodule
