// Layer testbench models

package tb_layer_pkg;
  import mdp_pkg::*;

  // Random numbers (xorshift64*)
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void seed_random(longint unsigned seed);
    rng_state = (seed + 1) * 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned random32();
    longint unsigned product;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    product   = rng_state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : random32() % n;
  endfunction

  function automatic int between(int low, int high);
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic pix_t random_pix();
    pix_t pix;
    pix.a  = COMP_W'(random32());
    pix.c0 = COMP_W'(random32());
    pix.c1 = COMP_W'(random32());
    pix.c2 = COMP_W'(random32());
    return pix;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Expand an n-bit component by repeating its bits from the top
  function automatic logic [COMP_W-1:0] expand_bits(int unsigned value, int n);
    logic [COMP_W-1:0] result;
    for (int i = 0; i < COMP_W; i++) begin
      result[COMP_W-1-i] = value[n-1-(i%n)];
    end
    return result;
  endfunction

  // Visible window of a layer, from the derived-value formulas
  typedef struct {
    int hact;
    int vact;
    int win_x;
    int win_y;
    int win_w;
    int win_h;
    int vis_x0;
    int vis_x1;
    int vis_y0;
    int vis_y1;
    bit vis;
    int j0;
    int i0;
  } window_t;

  function automatic window_t derive_window(int hact, int vact, int win_x, int win_y, int win_w,
                                            int win_h);
    window_t w;
    w.hact   = hact;
    w.vact   = vact;
    w.win_x  = win_x;
    w.win_y  = win_y;
    w.win_w  = win_w;
    w.win_h  = win_h;
    w.vis_x0 = max_int(win_x, 0);
    w.vis_x1 = min_int(win_x + win_w, hact);
    w.vis_y0 = max_int(win_y, 0);
    w.vis_y1 = min_int(win_y + win_h, vact);
    w.vis    = (w.vis_x0 < w.vis_x1) && (w.vis_y0 < w.vis_y1);
    w.j0     = w.vis_x0 - win_x;
    w.i0     = w.vis_y0 - win_y;
    return w;
  endfunction

  function automatic int window_width(window_t w);
    return w.vis ? w.vis_x1 - w.vis_x0 : 0;
  endfunction

  function automatic int window_height(window_t w);
    return w.vis ? w.vis_y1 - w.vis_y0 : 0;
  endfunction

  // Pick a window of one of several shapes
  // Kinds: 0 inside, 1 width 1, 2 width 2, 3 width 3, 4 off left, 5 off right,
  // 6 off top, 7 off bottom, 8 off both sides, 9 wholly off screen, 10 full
  // screen, others random.
  localparam int WINDOW_KINDS = 12;

  function automatic window_t pick_window(int kind, int hact, int vact);
    int win_x;
    int win_y;
    int win_w;
    int win_h;
    win_w = between(1, hact);
    win_h = between(1, vact);
    win_x = between(0, hact - win_w);
    win_y = between(0, vact - win_h);
    case (kind)
      1, 2, 3: begin
        win_w = min_int(kind, hact);
        win_x = between(0, hact - win_w);
      end
      4: win_x = -between(1, win_w + 2);
      5: win_x = hact - win_w + between(1, win_w + 2);
      6: win_y = -between(1, win_h + 2);
      7: win_y = vact - win_h + between(1, win_h + 2);
      8: begin
        win_w = hact + between(2, 8);
        win_x = -between(1, win_w - hact - 1);
      end
      9: begin
        if (chance(50)) win_x = chance(50) ? -win_w - between(0, 3) : hact + between(0, 3);
        else win_y = chance(50) ? -win_h - between(0, 3) : vact + between(0, 3);
      end
      10: begin
        win_x = 0;
        win_y = 0;
        win_w = hact;
        win_h = vact;
      end
      default: begin
        win_w = between(1, hact + 4);
        win_h = between(1, vact + 2);
        win_x = between(-win_w, hact);
        win_y = between(-win_h, vact);
      end
    endcase
    return derive_window(hact, vact, win_x, win_y, win_w, win_h);
  endfunction

  // Window pixels as the pipeline delivers them
  // Rows are packed from the first visible pixel, two pixels a beat, and the
  // padding pixel of an odd row carries random data.
  function automatic void window_beats(int width, int height, pix_t pixels[], bit premult,
                                       ref beat_t beats[$]);
    int pairs;
    beats.delete();
    pairs = (width + 1) / 2;
    for (int row = 0; row < height; row++) begin
      for (int k = 0; k < pairs; k++) begin
        beat_t beat;
        beat.pix[0] = pixels[row*width+2*k];
        beat.pv[0]  = 1'b1;
        if (2 * k + 1 < width) begin
          beat.pix[1] = pixels[row*width+2*k+1];
          beat.pv[1]  = 1'b1;
        end else begin
          beat.pix[1] = random_pix();
          beat.pv[1]  = 1'b0;
        end
        beat.premult = premult;
        beat.sol = (k == 0);
        beat.eol = (k == pairs - 1);
        beat.eof = beat.eol && (row == height - 1);
        beats.push_back(beat);
      end
    end
  endfunction

  // Screen-aligned beats of a window
  // Every pair of screen columns that meets the window gives one beat, and a
  // pixel is valid when its own column lies inside the window.
  function automatic void screen_beats(window_t w, pix_t pixels[], bit premult,
                                       ref beat_t beats[$]);
    int width;
    beats.delete();
    if (!w.vis) return;
    width = w.vis_x1 - w.vis_x0;
    for (int y = w.vis_y0; y < w.vis_y1; y++) begin
      for (int pair = w.vis_x0 / 2; pair <= (w.vis_x1 - 1) / 2; pair++) begin
        beat_t beat;
        beat = '0;
        for (int i = 0; i < PPC; i++) begin
          int x;
          x = 2 * pair + i;
          beat.pv[i] = (x >= w.vis_x0) && (x < w.vis_x1);
          if (beat.pv[i]) beat.pix[i] = pixels[(y-w.vis_y0)*width+(x-w.vis_x0)];
        end
        beat.premult = premult;
        beat.sol = (pair == w.vis_x0 / 2);
        beat.eol = (pair == (w.vis_x1 - 1) / 2);
        beat.eof = beat.eol && (y == w.vis_y1 - 1);
        beats.push_back(beat);
      end
    end
  endfunction

  // Fill pixel of a layer
  function automatic pix_t fill_pixel(logic [PORT_PIX_W-1:0] color);
    pix_t pix;
    pix.a  = COMP_W'(COMP_MAX);
    pix.c0 = expand_bits(int'(color[29:20]), PORT_COMP_W);
    pix.c1 = expand_bits(int'(color[19:10]), PORT_COMP_W);
    pix.c2 = expand_bits(int'(color[9:0]), PORT_COMP_W);
    return pix;
  endfunction

  // Cases met by a test
  int coverage[string];

  function automatic void note_case(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function automatic void cover_window(window_t w, bit owned);
    int width;
    if (!owned) begin
      note_case("unowned");
      return;
    end
    if (!w.vis) begin
      note_case("off_screen");
      return;
    end
    width = w.vis_x1 - w.vis_x0;
    note_case(w.vis_x0 % 2 == 0 ? "even_x" : "odd_x");
    if (width <= 3) note_case($sformatf("width_%0d", width));
    if (width % 2 == 1) note_case("odd_width");
    if (w.win_x < 0) note_case("clip_left");
    if (w.win_x + w.win_w > w.hact) note_case("clip_right");
    if (w.win_y < 0) note_case("clip_top");
    if (w.win_y + w.win_h > w.vact) note_case("clip_bottom");
  endfunction

  // Print the cases met and count the required ones that were missed
  function automatic int missed_coverage(string required[$]);
    int missed;
    string line;
    missed = 0;
    line   = "";
    foreach (coverage[name]) line = {line, $sformatf(" %s=%0d", name, coverage[name])};
    $display("coverage:%s", line);
    foreach (required[i]) begin
      if (!coverage.exists(required[i])) begin
        $display("ERROR case never met: %s", required[i]);
        missed++;
      end
    end
    return missed;
  endfunction

  function automatic string beat_text(beat_t beat);
    return $sformatf(
        "pv=%b sol=%b eol=%b eof=%b pm=%b p0=%012h p1=%012h",
        beat.pv,
        beat.sol,
        beat.eol,
        beat.eof,
        beat.premult,
        beat.pix[0],
        beat.pix[1]
    );
  endfunction

endpackage
