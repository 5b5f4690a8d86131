// Reference of the register banks and the configuration checker

package tb_regs_ref;

  // Bank sizes in registers
  localparam int OUT_REGS = 23;
  localparam int LAYER_REGS = 30;
  localparam int GFX_REGS = 17;
  localparam int WB_REGS = 20;

  // Rule bits
  localparam int R_TIMING = 0;
  localparam int R_COMMIT_LINE = 1;
  localparam int R_FORMAT = 2;
  localparam int R_SCALE = 3;
  localparam int R_PITCH = 4;
  localparam int R_ALIGN = 5;
  localparam int R_FETCH = 6;
  localparam int R_WORK = 7;
  localparam int R_WINDOW = 8;
  localparam int R_OWNER = 9;
  localparam int R_RINGS = 10;
  localparam int R_THRESH = 11;
  localparam int R_ROTATION = 12;
  localparam int R_STRIPS = 13;

  localparam int NONE = 3;
  localparam int WB = 2;

  // Raw register words of every bank
  typedef struct {
    int unsigned out_r[2][OUT_REGS];
    int unsigned layer_r[4][LAYER_REGS];
    int unsigned wb_r[WB_REGS];
  } banks_t;

  // Strip walk of one plane of a rotated layer
  typedef struct {
    longint strip_first;
    longint strips;
    longint tile_first;
    longint tiles;
    longint line_first;
    longint lines;
    longint head;
    longint tail;
  } walk_t;

  // Values derived for one layer
  typedef struct {
    bit vis;
    longint vis_x0;
    longint vis_x1;
    longint vis_y0;
    longint vis_y1;
    longint src_x;
    longint src_y;
    longint src_w;
    longint src_h;
    longint src_hphase;
    longint src_vphase;
    longint vcrop_x;
    longint vcrop_y;
    longint vcrop_w;
    longint vcrop_h;
    walk_t walk[2];
  } derived_t;

  typedef struct {
    int unsigned cause[3];
    int unsigned layers[3];
    derived_t derived[4];
  } verdict_t;

  // Writable bits of each register
  function automatic int unsigned out_mask(int index);
    case (index)
      0: return 32'h0000_037F;
      5, 6, 7, 15: return 32'h0000_FFFF;
      8, 10: return 32'h3FFF_FFFF;
      9: return 32'h0000_00FF;
      16, 17, 18: return 32'h1FFF_1FFF;
      19: return 32'h0000_FF07;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int unsigned layer_mask(int layer, int index);
    case (index)
      0: return 32'h00FF_03FF;
      1: return (layer >= 2) ? 32'h0000_371F : 32'h0000_301F;
      9, 10: return 32'h00FF_FFFF;
      11: return 32'h3FFF_FFFF;
      12, 13: return 32'h0000_3F3F;
      14, 15: return 32'h00FF_FFFF;
      16: return 32'h000F_FFFF;
      17, 18: return 32'h0007_FFFF;
      25: return 32'h0000_FFFF;
      26, 27, 28: return 32'h1FFF_1FFF;
      29: return 32'h0000_00FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int unsigned wb_mask(int index);
    case (index)
      0: return 32'h0000_003F;
      1: return 32'h0000_001F;
      6, 7: return 32'h0007_FFFF;
      14, 18: return 32'h0000_FFFF;
      15, 16, 17: return 32'h1FFF_1FFF;
      19: return 32'h0;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Reset values
  function automatic int unsigned out_reset(int index);
    case (index)
      9: return 32'hFF;
      11, 13, 15: return 32'h1000;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned layer_reset(int index);
    case (index)
      0: return 32'h00FF_0003;
      17, 18: return 32'h1_0000;
      21, 23, 25: return 32'h1000;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned wb_reset(int index);
    case (index)
      6, 7: return 32'h1_0000;
      10, 12, 14: return 32'h1000;
      default: return 0;
    endcase
  endfunction

  function automatic void reset_banks(ref banks_t b);
    for (int k = 0; k < 2; k++) for (int i = 0; i < OUT_REGS; i++) b.out_r[k][i] = out_reset(i);
    for (int l = 0; l < 4; l++)
    for (int i = 0; i < LAYER_REGS; i++) b.layer_r[l][i] = layer_reset(i);
    for (int i = 0; i < WB_REGS; i++) b.wb_r[i] = wb_reset(i);
  endfunction

  // Field helpers
  function automatic longint lo16(int unsigned w);
    return longint'(w & 32'hFFFF);
  endfunction

  function automatic longint hi16(int unsigned w);
    return longint'(w >> 16);
  endfunction

  function automatic longint slo16(int unsigned w);
    return longint'(shortint'(w[15:0]));
  endfunction

  function automatic longint shi16(int unsigned w);
    return longint'(shortint'(w[31:16]));
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return -floor_div(-a, b);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // Formats: planes used, bytes per pixel of a packed format
  function automatic int planes_of(int fmt);
    if (fmt <= 11) return 1;
    if (fmt <= 14) return 2;
    return 0;
  endfunction

  function automatic int packed_bpp(int fmt);
    case (fmt)
      0, 1, 2, 3, 8: return 4;
      4: return 3;
      5, 6, 7: return 2;
      9: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint beats(longint first, longint last_end);
    if (last_end <= first) return 0;
    return floor_div(last_end - 1, 32) - floor_div(first, 32) + 1;
  endfunction

  // Byte range of a plane for source columns x .. x + w - 1
  function automatic void plane_range(int fmt, int plane, longint x, longint w, longint crop_x,
                                      longint crop_w, output longint first,
                                      output longint last_end);
    longint cs0, cs1, s;
    cs0 = floor_div(x, 2);
    cs1 = min2(floor_div(x + w, 2), floor_div(crop_x + crop_w - 1, 2));
    s   = (fmt == 14) ? 2 : 1;
    if (fmt <= 9) begin
      first = x * packed_bpp(fmt);
      last_end = (x + w) * packed_bpp(fmt);
    end else if (fmt <= 11) begin
      first = 4 * cs0;
      last_end = 4 * (cs1 + 1);
    end else if (plane == 0) begin
      first = x * s;
      last_end = (x + w) * s;
    end else begin
      first = 2 * s * cs0;
      last_end = 2 * s * (cs1 + 1);
    end
  endfunction

  // Ring intervals
  function automatic bit ring_overlap(longint b0, longint s0, longint b1, longint s1);
    if ((s0 == 0) || (s1 == 0)) return 0;
    return (b0 < b1 + s1) && (b1 < b0 + s0);
  endfunction

  // Active state that the checker reads
  typedef struct {
    int owner[4];
    int fmt[4];
    int ring_base[4][2];
    int ring_size[4][2];
    bit out_enable[2];
    longint out_hact[2];
    longint out_vact[2];
  } active_t;

  function automatic void reset_active(ref active_t a);
    for (int l = 0; l < 4; l++) begin
      a.owner[l] = NONE;
      a.fmt[l]   = 0;
      for (int p = 0; p < 2; p++) begin
        a.ring_base[l][p] = 0;
        a.ring_size[l][p] = 0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      a.out_enable[k] = 0;
      a.out_hact[k]   = 0;
      a.out_vact[k]   = 0;
    end
  endfunction

  // Timing and commit-line rules of an output
  function automatic int unsigned output_rules(const ref banks_t b, int k);
    int unsigned cause;
    longint hact, htotal, hss, hse, vact, vt0, vt1, vss, vse, c, budget;
    bit il;
    hact = lo16(b.out_r[k][1]);
    htotal = hi16(b.out_r[k][1]);
    hss = lo16(b.out_r[k][2]);
    hse = hi16(b.out_r[k][2]);
    vact = lo16(b.out_r[k][3]);
    vt0 = hi16(b.out_r[k][3]);
    vss = lo16(b.out_r[k][4]);
    vse = hi16(b.out_r[k][4]);
    vt1 = lo16(b.out_r[k][5]);
    c = lo16(b.out_r[k][6]);
    budget = lo16(b.out_r[k][7]);
    il = b.out_r[k][0][1];
    cause = 0;
    if ((hact % 2) || (htotal % 2) || (hss % 2) || (hse % 2) || (hact < 2) || (hact > 3840) ||
        (htotal < max2(
            hact + 2, 128
        )) || !(hact <= hss && hss < hse && hse <= htotal) || !(1 <= vact && vact < vt0) ||
            !(vss < vse && vse <= vt0) || (il && ((vact >= vt1) || (htotal % 4 != 0))) ||
            (hact / 2 > budget))
      cause |= 1 << R_TIMING;
    if (!il) begin
      if (!(vact <= c && c <= vt0 - 4)) cause |= 1 << R_COMMIT_LINE;
    end else begin
      if (!(vt0 + vact <= c && c <= vt0 + vt1 - 4 && c - vt1 >= vact)) cause |= 1 << R_COMMIT_LINE;
    end
    return cause;
  endfunction

  // Nothing derived
  function automatic derived_t derived_zero();
    derived_t d;
    d.vis = 0;
    d.vis_x0 = 0;
    d.vis_x1 = 0;
    d.vis_y0 = 0;
    d.vis_y1 = 0;
    d.src_x = 0;
    d.src_y = 0;
    d.src_w = 0;
    d.src_h = 0;
    d.src_hphase = 0;
    d.src_vphase = 0;
    d.vcrop_x = 0;
    d.vcrop_y = 0;
    d.vcrop_w = 0;
    d.vcrop_h = 0;
    for (int p = 0; p < 2; p++) d.walk[p] = '{0, 0, 0, 0, 0, 0, 0, 0};
    return d;
  endfunction

  // Tiled surfaces: element bytes e and tile rows T of a plane, 0 when it cannot be rotated
  function automatic void tile_shape(int fmt, int plane, output longint e, output longint t);
    e = 0;
    t = 0;
    if (plane == 0) begin
      case (fmt)
        0, 1, 2, 3, 8: begin
          e = 4;
          t = 16;
        end
        5, 6, 7, 14: begin
          e = 2;
          t = 32;
        end
        9, 12, 13: begin
          e = 1;
          t = 64;
        end
        default: ;
      endcase
    end else begin
      case (fmt)
        12, 13: begin
          e = 2;
          t = 32;
        end
        14: begin
          e = 4;
          t = 16;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic longint mod_floor(longint a, longint b);
    return a - b * floor_div(a, b);
  endfunction

  function automatic longint round_up_odd(longint a);
    return (mod_floor(a, 2) == 1) ? a : a + 1;
  endfunction

  // Strip walk of a plane, for lines l0 to l1 and sample positions k0 to k1
  // Line l is plane column l + f (90 degrees) or g - l (270 degrees), sample
  // position k is plane row h - k (90 degrees) or k + e0 (270 degrees).
  function automatic walk_t strip_walk(bit rot90, longint l0, longint l1, longint k0, longint k1,
                                       longint n, longint f, longint g, longint h, longint e0,
                                       longint e, longint t);
    walk_t w;
    longint x0, x1, y0, y1;
    if (rot90) begin
      x0 = l0 + f;
      x1 = l1 + f;
      y0 = h - k0;
      y1 = h - k1;
      w.strips = floor_div(x1, 2) - floor_div(x0, 2) + 1;
      w.tiles = floor_div(y0, t) - floor_div(y1, t) + 1;
      w.line_first = mod_floor(x0, 2);
      w.head = (t - 1 - mod_floor(y0, t)) * e;
      w.tail = mod_floor(y1, t) * e;
    end else begin
      x0 = g - l0;
      x1 = g - l1;
      y0 = k0 + e0;
      y1 = k1 + e0;
      w.strips = floor_div(x0, 2) - floor_div(x1, 2) + 1;
      w.tiles = floor_div(y1, t) - floor_div(y0, t) + 1;
      w.line_first = 1 - mod_floor(x0, 2);
      w.head = mod_floor(y0, t) * e;
      w.tail = (t - 1 - mod_floor(y1, t)) * e;
    end
    w.strip_first = floor_div(x0, 2);
    w.tile_first = floor_div(y0, t);
    w.lines = n;
    // An empty range walks nothing
    w.strips = max2(w.strips, 0);
    w.tiles = max2(w.tiles, 0);
    return w;
  endfunction

  // Layer rules that need only the layer, and its derived values
  function automatic int unsigned layer_rules(const ref banks_t b, int l, int k,
                                              output derived_t d);
    int unsigned cause;
    int unsigned r[LAYER_REGS];
    int fmt, np, rot;
    bit video, scale, ffetch, rotated;
    longint crop_x, crop_y, crop_w, crop_h, win_x, win_y, win_w, win_h, hstep, vstep, hph, vph;
    longint area_w, area_h, wx, wy, vx0, vx1, vy0, vy1, j0, j1, i0, i1;
    longint ah, bh, av, bv, p0, p1, q0, q1, rows0, rows1, first, last_end, fetch, work, budget;
    longint n_c, y_b, x_r, c90, c270, vcx, vcy, vcw, vch, e, t, src_w_work;
    bit visible;
    r = b.layer_r[l];
    video = l >= 2;
    fmt = r[1] & 32'h1F;
    np = planes_of(fmt);
    scale = r[1][10];
    rot = (r[1] >> 12) & 3;
    rotated = (rot == 1) || (rot == 3);
    ffetch = r[0][4];
    crop_x = lo16(r[5]);
    crop_y = hi16(r[5]);
    crop_w = lo16(r[6]);
    crop_h = hi16(r[6]);
    win_x = slo16(r[7]);
    win_y = shi16(r[7]);
    win_w = lo16(r[8]);
    win_h = hi16(r[8]);
    hstep = longint'(r[17]);
    vstep = longint'(r[18]);
    hph = longint'(int'(r[19]));
    vph = longint'(int'(r[20]));
    cause = 0;

    // Crop of the rotated image
    n_c = (rotated && ffetch) ? 2 * crop_w : crop_w;
    y_b = crop_y + crop_h - 1;
    x_r = crop_x + n_c - 1;
    c90 = round_up_odd(y_b);
    c270 = round_up_odd(x_r);
    vcx = crop_x;
    vcy = crop_y;
    vcw = crop_w;
    vch = crop_h;
    if (rotated) begin
      vcw = crop_h;
      vch = crop_w;
      vcx = (rot == 1) ? c90 - y_b : mod_floor(crop_y, 2);
      vcy = (rot == 1) ? mod_floor(crop_x, 2) : c270 - x_r;
    end

    // Format
    if ((fmt > 14) || (!video && fmt > 9) || (video && fmt == 9)) cause |= 1 << R_FORMAT;
    if (ffetch && fmt >= 12 && fmt <= 14) cause |= 1 << R_FORMAT;

    // Scale, with the window against the crop of the rotated image
    if (scale) begin
      if (!video || ffetch || hstep < 'h1000 || hstep > 'h40000 || vstep < 'h1000 ||
          vstep > 'h40000)
        cause |= 1 << R_SCALE;
    end else if (win_w != vcw || win_h != vch) begin
      cause |= 1 << R_SCALE;
    end

    // Pitch and alignment, over the whole crop
    for (int p = 0; p < np; p++) begin
      longint pitch, base, x_max;
      pitch = (p == 0) ? lo16(r[4]) : hi16(r[4]);
      base  = (p == 0) ? longint'(r[2]) : longint'(r[3]);
      if (rotated) begin
        x_max = (p == 0) ? crop_x + n_c - 1 : floor_div(crop_x + n_c - 1, 2);
        // The pitch counts tiles of 128 bytes and has no alignment
        if (pitch < floor_div(x_max, 2) + 1) cause |= 1 << R_PITCH;
        if (base % 128) cause |= 1 << R_ALIGN;
      end else begin
        plane_range(fmt, p, crop_x, crop_w, crop_x, crop_w, first, last_end);
        if (last_end > pitch) cause |= 1 << R_PITCH;
        if ((base % 32) || (pitch % 32)) cause |= 1 << R_ALIGN;
      end
    end

    // Window, with twice the rows of a field-fetched crop
    if (crop_w < 1 || crop_h < 1 || win_w < 1 || win_h < 1 ||
        crop_y + (ffetch ? 2 : 1) * crop_h > 65535 || win_x + win_w > 32767 ||
        win_y + win_h > 32767)
      cause |= 1 << R_WINDOW;
    if (rotated ? (crop_h > 3840 || crop_x + n_c > 65535) : (crop_w > 3840 || crop_x + crop_w > 65535))
      cause |= 1 << R_WINDOW;

    // Rotation
    if (rot == 2 || (rotated && (fmt == 4 || fmt == 10 || fmt == 11))) cause |= 1 << R_ROTATION;

    // Ring bounds and thresholds
    for (int p = 0; p < np; p++) begin
      longint base, size, low, high, urgent;
      base = r[12+p] & 32'h3F;
      size = (r[12+p] >> 8) & 32'h3F;
      low = r[14+p] & 32'hFF;
      high = (r[14+p] >> 8) & 32'hFF;
      urgent = (r[14+p] >> 16) & 32'hFF;
      if (size < 1 || base + size > 48) cause |= 1 << R_RINGS;
      if (low > high || high > 4 * size || urgent > low) cause |= 1 << R_THRESH;
    end

    // Visible window in the owner's area
    if (k == WB) begin
      wx = 0;
      wy = 0;
      area_w = win_w;
      area_h = win_h;
      budget = 0;
    end else begin
      wx = win_x;
      wy = win_y;
      area_w = lo16(b.out_r[k][1]);
      area_h = lo16(b.out_r[k][3]);
      budget = lo16(b.out_r[k][7]);
    end
    vx0 = max2(wx, 0);
    vx1 = min2(wx + win_w, area_w);
    vy0 = max2(wy, 0);
    vy1 = min2(wy + win_h, area_h);
    visible = (vx0 < vx1) && (vy0 < vy1);
    j0 = vx0 - wx;
    j1 = vx1 - wx - 1;
    i0 = vy0 - wy;
    i1 = vy1 - wy - 1;

    // Source rectangle in the rotated image
    d = derived_zero();
    if (scale) begin
      p0 = hph + j0 * hstep;
      p1 = hph + j1 * hstep;
      q0 = vph + i0 * vstep;
      q1 = vph + i1 * vstep;
      ah = max2(0, floor_div(p0, 65536) - 2);
      bh = min2(vcw - 1, floor_div(p1, 65536) + 3);
      av = max2(0, floor_div(q0, 65536) - 1);
      bv = min2(vch - 1, floor_div(q1, 65536) + 2);
      if (ah > bh || av > bv) visible = 0;
      d.src_hphase = p0 - ah * 65536;
      d.src_vphase = q0 - av * 65536;
    end else begin
      ah = j0;
      bh = j1;
      av = i0;
      bv = i1;
    end
    if (visible) begin
      d.vis = 1;
      d.vis_x0 = vx0;
      d.vis_x1 = vx1;
      d.vis_y0 = vy0;
      d.vis_y1 = vy1;
      d.src_x = vcx + ah;
      d.src_y = vcy + ((ffetch && !scale) ? 2 * av : av);
      d.src_w = bh - ah + 1;
      d.src_h = bv - av + 1;
      rows0 = scale ? ceil_div(vstep, 65536) : 1;
      rows1 = ceil_div(rows0, 2);

      // Strip walk of each used plane
      if (rotated) begin
        for (int p = 0; p < np; p++) begin
          tile_shape(fmt, p, e, t);
          if (e == 0) continue;
          if (p == 0) begin
            d.walk[0] = strip_walk(rot == 1, d.src_y, d.src_y + (ffetch ? 2 : 1) * d.src_h - 1,
                                   d.src_x, d.src_x + d.src_w - 1,
                                   (ffetch ? 2 : 1) * d.src_h, crop_x - vcy, c270, c90,
                                   crop_y - vcx, e, t);
          end else begin
            longint cs0, cs1, cr0, cr1;
            cs0 = floor_div(d.src_x, 2);
            cs1 = min2(floor_div(d.src_x + d.src_w, 2), floor_div(vcx + vcw - 1, 2));
            cr0 = floor_div(d.src_y, 2);
            cr1 = min2(floor_div(d.src_y + d.src_h, 2), floor_div(vcy + vch - 1, 2));
            d.walk[1] = strip_walk(rot == 1, cr0, cr1, cs0, cs1, cr1 - cr0 + 1,
                                   floor_div(crop_x, 2), (c270 - 1) / 2, (c90 - 1) / 2,
                                   floor_div(crop_y, 2), e, t);
          end
        end
      end

      // Fetch per output line
      fetch = 0;
      if (rotated) begin
        if (ffetch) fetch = 128 * d.walk[0].tiles;
        else fetch = 64 * (d.walk[0].tiles * rows0 + d.walk[1].tiles * rows1);
      end else begin
        for (int p = 0; p < np; p++) begin
          plane_range(fmt, p, d.src_x, d.src_w, crop_x, crop_w, first, last_end);
          fetch += 32 * beats(first, last_end) * ((p == 0) ? rows0 : rows1);
        end
      end
      if (fetch > longint'(r[16])) cause |= 1 << R_FETCH;

      // Work per output line, a pass of a rotated layer reading whole tiles
      // An undefined format has no line work, not even the visible pairs of a video layer
      src_w_work = d.src_w;
      if (rotated) begin
        tile_shape(fmt, 0, e, t);
        src_w_work = d.walk[0].tiles * t;
      end
      if (k != WB && np > 0) begin
        if (video)
          work = max2(
              ceil_div(src_w_work, (fmt <= 4 || fmt == 8) ? 4 : 8) * rows0, ceil_div(vx1 - vx0, 2)
          );
        else work = ceil_div(src_w_work, 2);
        if (work > budget) cause |= 1 << R_WORK;
      end

      // Two strips in each used ring of a rotated layer
      if (rotated) begin
        for (int p = 0; p < np; p++) begin
          if (((r[12+p] >> 8) & 32'h3F) * 2048 < 2 * 128 * d.walk[p].tiles) cause |= 1 << R_STRIPS;
        end
      end
    end else begin
      d = derived_zero();
    end
    d.vcrop_x = vcx;
    d.vcrop_y = vcy;
    d.vcrop_w = vcw;
    d.vcrop_h = vch;
    return cause;
  endfunction

  // Write-back rules
  function automatic int unsigned wb_rules(const ref banks_t b, const ref active_t a,
                                           input bit go[3]);
    int unsigned cause;
    int src, fmt;
    bit ok, scale, two;
    longint sw, sh, ow, oh, row0, row1, p0, p1;
    src = (b.wb_r[0] >> 1) & 7;
    scale = b.wb_r[0][5];
    fmt = b.wb_r[1] & 32'h1F;
    ow = lo16(b.wb_r[5]);
    oh = hi16(b.wb_r[5]);
    p0 = lo16(b.wb_r[4]);
    p1 = hi16(b.wb_r[4]);
    cause = 0;
    ok = 0;
    sw = 0;
    sh = 0;
    if (src < 2) begin
      if (go[src]) begin
        ok = b.out_r[src][0][0];
        sw = lo16(b.out_r[src][1]);
        sh = lo16(b.out_r[src][3]);
      end else begin
        ok = a.out_enable[src];
        sw = a.out_hact[src];
        sh = a.out_vact[src];
      end
    end else if (src < 6) begin
      ok = (b.layer_r[src-2][0] & 3) == WB;
      sw = lo16(b.layer_r[src-2][8]);
      sh = hi16(b.layer_r[src-2][8]);
    end
    if (!ok) cause |= 1 << 0;
    two  = 0;
    row1 = 0;
    case (fmt)
      0: row0 = 4 * ow;
      5: row0 = 2 * ow;
      10, 11: row0 = 4 * ceil_div(ow, 2);
      12, 13: begin
        row0 = ow;
        row1 = 2 * ceil_div(ow, 2);
        two  = 1;
      end
      14: begin
        row0 = 2 * ow;
        row1 = 4 * ceil_div(ow, 2);
        two  = 1;
      end
      default: begin
        row0 = 0;
        cause |= 1 << 2;
      end
    endcase
    if (scale) begin
      longint hs, vs;
      hs = longint'(b.wb_r[6]);
      vs = longint'(b.wb_r[7]);
      if (hs < 'h1000 || hs > 'h40000 || vs < 'h1000 || vs > 'h40000) cause |= 1 << 3;
    end else if (ow != sw || oh != sh) begin
      cause |= 1 << 3;
    end
    if (row0 > p0 || (two && row1 > p1)) cause |= 1 << 4;
    if (!cause[2] && ((b.wb_r[2] % 32) || (p0 % 32) || (two && ((b.wb_r[3] % 32) || (p1 % 32)))))
      cause |= 1 << 5;
    return cause;
  endfunction

  // Every owner's verdict
  function automatic verdict_t check(const ref banks_t b, const ref active_t a, input bit go[3]);
    verdict_t v;
    int unsigned lc[4];
    int owner[4];
    for (int l = 0; l < 4; l++) begin
      owner[l] = b.layer_r[l][0] & 3;
      lc[l] = 0;
      v.derived[l] = derived_zero();
    end

    // Rules of each layer in a set
    for (int l = 0; l < 4; l++) begin
      int k;
      k = owner[l];
      if (k == NONE) continue;
      lc[l] = layer_rules(b, l, k, v.derived[l]);

      // Ownership
      if (a.owner[l] != NONE && a.owner[l] != k) lc[l] |= 1 << R_OWNER;
      for (int m = 0; m < 4; m++) begin
        if (m != l && owner[m] == k && ((b.layer_r[m][0] >> 2) & 3) == ((b.layer_r[l][0] >> 2) & 3))
          lc[l] |= 1 << R_OWNER;
      end

      // Rings against the set, the other active sets and the other pending sets
      for (int p = 0; p < planes_of(b.layer_r[l][1] & 32'h1F); p++) begin
        longint base, size;
        base = b.layer_r[l][12+p] & 32'h3F;
        size = (b.layer_r[l][12+p] >> 8) & 32'h3F;
        for (int m = 0; m < 4; m++) begin
          int j;
          j = owner[m];
          if (j != NONE && (j == k || go[j])) begin
            for (int q = 0; q < planes_of(b.layer_r[m][1] & 32'h1F); q++) begin
              if (m == l && q == p) continue;
              if (ring_overlap(
                      base, size, b.layer_r[m][12+q] & 32'h3F, (b.layer_r[m][12+q] >> 8) & 32'h3F
                  ))
                lc[l] |= 1 << R_RINGS;
            end
          end
          if (a.owner[m] != NONE && a.owner[m] != k) begin
            for (int q = 0; q < planes_of(a.fmt[m]); q++) begin
              if (ring_overlap(base, size, a.ring_base[m][q], a.ring_size[m][q]))
                lc[l] |= 1 << R_RINGS;
            end
          end
        end
      end
    end

    // Collect per owner
    for (int k = 0; k < 3; k++) begin
      // Own rules only for an enabled owner
      if (k < 2) v.cause[k] = b.out_r[k][0][0] ? output_rules(b, k) : 0;
      else v.cause[k] = b.wb_r[0][0] ? wb_rules(b, a, go) : 0;
      v.layers[k] = 0;
      for (int l = 0; l < 4; l++) begin
        if (owner[l] == k) begin
          v.cause[k] |= lc[l];
          if (lc[l] != 0) v.layers[k] |= 1 << l;
        end
      end
    end
    return v;
  endfunction

  // Commit point of owner k in one cycle (the interface specification, section Commit point)
  function automatic bit is_commit_point(int k, bit active_enable, bit commit_event, bit wb_busy);
    if (k == WB) return !wb_busy;
    return active_enable ? commit_event : 1'b1;
  endfunction

  // First commit point at or after the cycle the verdict turns ready, -1 if none among the events
  function automatic longint first_commit_point(int k, bit active_enable, longint ready,
                                                longint events[$]);
    longint point;
    point = -1;
    for (longint c = ready; c <= ready + 100000; c++) begin
      bit event_here;
      event_here = 0;
      foreach (events[i]) if (events[i] == c) event_here = 1;
      if (is_commit_point(k, active_enable, event_here, 0)) begin
        point = c;
        break;
      end
    end
    return point;
  endfunction

  // Tables: 0, 1 CLUTs, 2 to 4 scalers of V0, V1 and write-back, 5, 6 gamma
  localparam int TABLES = 7;
  localparam int T_SCOEF0 = 2;
  localparam int T_SCOEF_WB = 4;
  localparam int T_GAMMA0 = 5;

  function automatic longint copy_length(int t);
    if (t < T_SCOEF0) return 256;
    if (t < T_GAMMA0) return 641;
    return 1024;
  endfunction

  function automatic int layer_table(int l);
    return (l < 2) ? l : T_SCOEF0 + l - 2;
  endfunction

  function automatic int table_of_addr(logic [15:0] addr);
    if (addr >= 16'h8000) return T_GAMMA0 + int'(addr >= 16'hC000);
    if (addr >= 16'h2000 && addr < 16'h5000) return T_SCOEF0 + int'(addr[15:12]) - 2;
    if (addr >= 16'h1000 && addr < 16'h1800) return int'(addr[10]);
    return -1;
  endfunction

  // One copy run: the cycles in which it runs and the owner it belongs to
  typedef struct {
    int t;
    int owner;
    longint first;
    longint last;
  } copy_run_t;

  // Copy state: tables written since their last copy started, and every run so far
  typedef struct {
    bit written[TABLES];
    copy_run_t runs[$];
  } copies_t;

  function automatic void copies_reset(ref copies_t s);
    for (int t = 0; t < TABLES; t++) s.written[t] = 1;
    s.runs.delete();
  endfunction

  // Latest run of table t that is running in cycle c, -1 if none
  function automatic int copy_running(input copies_t s, int t, longint c);
    for (int i = s.runs.size() - 1; i >= 0; i--) begin
      if (s.runs[i].t == t && s.runs[i].first <= c && c <= s.runs[i].last) return i;
    end
    return -1;
  endfunction

  // Start the copies of a commit of owner k in cycle c, given the shadow layer owners
  function automatic void copies_commit(ref copies_t s, input int k, input longint c,
                                        input int shadow_owner[4], output bit started[TABLES]);
    bit in_set[TABLES];
    for (int t = 0; t < TABLES; t++) begin
      in_set[t]  = 0;
      started[t] = 0;
    end
    if (k == WB) in_set[T_SCOEF_WB] = 1;
    else in_set[T_GAMMA0+k] = 1;
    for (int l = 0; l < 4; l++) if (shadow_owner[l] == k) in_set[layer_table(l)] = 1;
    for (int t = 0; t < TABLES; t++) begin
      int running;
      if (!in_set[t]) continue;
      running = copy_running(s, t, c);
      if (!(s.written[t] || running >= 0 || t == T_SCOEF_WB)) continue;
      started[t]   = 1;
      s.written[t] = 0;
      if (running >= 0) s.runs[running].last = c;
      s.runs.push_back('{t: t, owner: k, first: c + 1, last: c + copy_length(t)});
    end
  endfunction

  // First cycle after cycle from in which no copy belonging to owner k runs
  function automatic longint copies_idle(input copies_t s, int k, longint from);
    longint d;
    bit moved;
    d = from + 1;
    do begin
      moved = 0;
      foreach (s.runs[i]) begin
        if (s.runs[i].owner == k && s.runs[i].first <= d && d <= s.runs[i].last) begin
          d = s.runs[i].last + 1;
          moved = 1;
        end
      end
    end while (moved);
    return d;
  endfunction

  // Cycles in which table t has run since the runs were cleared
  function automatic longint copy_cycles(input copies_t s, int t);
    longint n;
    n = 0;
    foreach (s.runs[i]) if (s.runs[i].t == t) n += s.runs[i].last - s.runs[i].first + 1;
    return n;
  endfunction

  function automatic longint copy_end_cycle(input copies_t s, int t);
    longint last;
    last = -1;
    foreach (s.runs[i]) if (s.runs[i].t == t && s.runs[i].last > last) last = s.runs[i].last;
    return last;
  endfunction

  // Register addresses
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_VERSION = 16'h004;
  localparam logic [15:0] A_GO = 16'h008;
  localparam logic [15:0] A_COMMIT_STATUS = 16'h00C;
  localparam logic [15:0] A_ACTIVE_OWNERS = 16'h01C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] A_QOS = 16'h028;
  localparam logic [15:0] A_WB_STATUS = 16'h060;

  function automatic logic [15:0] a_reject(int k);
    return 16'h010 + 16'(4 * k);
  endfunction

  function automatic logic [15:0] a_out(int k, int index);
    return 16'h100 + 16'(128 * k + 4 * index);
  endfunction

  function automatic logic [15:0] a_layer(int l, int index);
    return 16'h200 + 16'(128 * l + 4 * index);
  endfunction

  function automatic logic [15:0] a_wb(int index);
    return 16'h400 + 16'(4 * index);
  endfunction

  function automatic logic [15:0] a_clut(int g, int i);
    return 16'h1000 + 16'(1024 * g + 4 * i);
  endfunction

  function automatic logic [15:0] a_scoef(int s, int phase, int slot);
    return 16'h2000 + 16'(4096 * s + 64 * phase + 4 * slot);
  endfunction

  function automatic logic [15:0] a_gamma(int k, int c, int i);
    return 16'h8000 + 16'(16384 * k + 4096 * c + 4 * i);
  endfunction

  // Layer register indices
  localparam int L_CTRL = 0, L_FORMAT = 1, L_BASE0 = 2, L_BASE1 = 3, L_PITCH = 4;
  localparam int L_CROP_POS = 5, L_CROP_SIZE = 6, L_WIN_POS = 7, L_WIN_SIZE = 8;
  localparam int L_FILL = 11, L_RING0 = 12, L_RING1 = 13, L_THRESH0 = 14, L_THRESH1 = 15;
  localparam int L_BUDGET = 16, L_HSTEP = 17, L_VSTEP = 18, L_HPHASE = 19, L_VPHASE = 20;

endpackage
