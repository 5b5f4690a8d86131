// Plane address generator: rows, beats and bursts inside the surface window

module formal_fetch_agen
  import mdp_pkg::*;
#(
    parameter  bit          CHROMA       = 1'b0,
    // Bounds on the pitch and on the surface rows of the crop, in bytes and rows
    parameter  int unsigned PITCH_LIMIT  = 1 << PITCH_W,
    parameter  int unsigned ROW_LIMIT    = 1 << (COORD_W + 1),
    // Give the solver the facts of the pitch product that the task arith proves
    parameter  bit          LEMMAS       = 1'b0,
    // Prove only those facts, on free values
    parameter  bit          ARITH        = 1'b0,
    // Also give the facts that relate each product to its value one cycle
    // earlier and to another term's, and its range
    parameter  bit          LINKS        = 1'b0,
    // Prove only the generator's row offset against the product
    parameter  bit          OFFSET       = 1'b0,
    localparam int unsigned BEAT_SHIFT   = $clog2(AXI_BEAT_BYTES),
    localparam int unsigned BEAT_ADDR_W  = AXI_ADDR_W - BEAT_SHIFT,
    localparam int unsigned POS_W        = COORD_W + 1,
    localparam int unsigned BYTE_W       = COORD_W + 3,
    localparam int unsigned ROW_BEATS_W  = BYTE_W - BEAT_SHIFT + 1,
    localparam int unsigned STEP_BEATS_W = PITCH_W - BEAT_SHIFT + 1,
    localparam int unsigned WIDE_W       = AXI_ADDR_W + 2
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input layer_cfg_t                    i_cfg,
    input logic                          i_start,
    input logic                          i_walk,
    input logic                          i_field,
    input logic                          i_abort,
    input logic                          i_take,
    // Generator state, tied to the generator's own registers by the proof
    // script so that induction can relate it to the reference
    input logic       [             1:0] i_state_state,
    input logic       [             1:0] i_state_strip_state,
    input logic       [             2:0] i_state_step,
    input logic       [ BEAT_ADDR_W-1:0] i_state_next_row,
    input logic       [ ROW_BEATS_W-1:0] i_state_row_left,
    input logic       [       POS_W-1:0] i_state_rows_left,
    input logic       [ ROW_BEATS_W-1:0] i_state_row_beats,
    input logic       [     COORD_W-1:0] i_state_src_x,
    input logic       [     COORD_W-1:0] i_state_src_y,
    input logic       [     COORD_W-1:0] i_state_src_w,
    input logic       [     COORD_W-1:0] i_state_src_h,
    input logic       [     COORD_W-1:0] i_state_crop_x,
    input logic       [     COORD_W-1:0] i_state_crop_y,
    input logic       [     COORD_W-1:0] i_state_crop_w,
    input logic       [     COORD_W-1:0] i_state_crop_h,
    input logic       [ BEAT_ADDR_W-1:0] i_state_base_beat,
    input logic       [     PITCH_W-1:0] i_state_pitch,
    input logic       [             2:0] i_state_unit_bytes,
    // Setup pipeline (the crop's rows are kept for a chroma plane only)
    input logic       [       POS_W-1:0] i_state_x_end,
    input logic       [       POS_W-1:0] i_state_x_last,
    input logic       [       POS_W-1:0] i_state_crop_x_last,
    input logic       [       POS_W-1:0] i_state_y_end,
    input logic       [       POS_W-1:0] i_state_crop_y_last,
    input logic       [       POS_W-1:0] i_state_unit_first,
    input logic       [       POS_W-1:0] i_state_unit_last,
    input logic       [       POS_W-1:0] i_state_row_first,
    input logic       [       POS_W-1:0] i_state_row_last,
    input logic       [      BYTE_W-1:0] i_state_byte_first,
    input logic       [      BYTE_W-1:0] i_state_byte_last,
    input logic       [       POS_W-1:0] i_state_rows,
    input logic       [ ROW_BEATS_W-1:0] i_state_first_beat,
    input logic       [ BEAT_ADDR_W-1:0] i_state_row_offset,
    input logic       [STEP_BEATS_W-1:0] i_state_step_beats,
    input logic       [ BEAT_ADDR_W-1:0] i_state_row_beat,
    input logic                          i_state_by_sample,
    input logic                          i_state_field_fetch,
    input logic                          i_state_parity,
    // Free values of the task arith
    input logic       [      WIDE_W-1:0] i_fact_rows,
    input logic       [      WIDE_W-1:0] i_fact_part,
    input logic                          i_fact_field,
    input logic       [     PITCH_W-1:0] i_fact_pitch,
    input logic       [       POS_W-1:0] i_fact_offset_rows
);

  localparam int unsigned ROW_BITS = $clog2(ROW_LIMIT + 1);
  localparam int unsigned PITCH_BITS = $clog2(PITCH_LIMIT);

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
  logic check_walk;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign check_walk = i_rst_n && started_r && !ARITH && !OFFSET;

  // Plane layout of a format, as the section Pixel formats gives it: bytes
  // per unit, and whether a unit is a chroma sample (pixel pair) or a pixel
  function automatic logic [2:0] unit_bytes_of(input fmt_e fmt);
    if (CHROMA) begin
      return (fmt == FMT_P010) ? 3'd4 : 3'd2;
    end
    unique case (fmt)
      FMT_RGB888: return 3'd3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_P010: return 3'd2;
      FMT_INDEX8, FMT_NV12, FMT_NV21: return 3'd1;
      default: return 3'd4;
    endcase
  endfunction

  function automatic logic by_sample_of(input fmt_e fmt);
    return CHROMA || fmt == FMT_UYVY || fmt == FMT_YUY2;
  endfunction

  function automatic logic two_plane(input fmt_e fmt);
    return fmt == FMT_NV12 || fmt == FMT_NV21 || fmt == FMT_P010;
  endfunction

  // Scale by bytes per unit, by rows and by the pitch. At reduced size the
  // operands of the pitch product are cut to it, which the frame respects. At
  // full size the product keeps the harness width, so that the solver of the
  // facts can rearrange it as a polynomial.
  function automatic logic [WIDE_W-1:0] times_unit(input logic [WIDE_W-1:0] value,
                                                   input logic [2:0] bytes);
    unique case (bytes)
      3'd1: return value;
      3'd2: return value << 1;
      3'd3: return (value << 1) + value;
      default: return value << 2;
    endcase
  endfunction

  function automatic logic [WIDE_W-1:0] times_step(input logic [WIDE_W-1:0] value,
                                                   input logic field_fetch);
    return field_fetch ? value << 1 : value;
  endfunction

  function automatic logic [WIDE_W-1:0] times_pitch(input logic [WIDE_W-1:0] rows,
                                                    input logic [PITCH_W-1:0] pitch);
    if (ROW_BITS + PITCH_BITS >= WIDE_W) begin
      return rows * WIDE_W'(pitch);
    end
    return WIDE_W'(ROW_BITS'(rows) * PITCH_BITS'(pitch));
  endfunction

  // Bytes from the row start to the end of the crop
  function automatic logic [WIDE_W-1:0] crop_end_of(
      input fmt_e fmt, input logic [COORD_W-1:0] crop_x, input logic [COORD_W-1:0] crop_w);
    if (by_sample_of(fmt)) begin
      return
          times_unit(((WIDE_W'(crop_x) + WIDE_W'(crop_w) - 1'b1) >> 1) + 1'b1, unit_bytes_of(fmt));
    end
    return times_unit(WIDE_W'(crop_x) + WIDE_W'(crop_w), unit_bytes_of(fmt));
  endfunction

  // What the checker guarantees of a visible layer's used plane: the rules
  // Format, Pitch, Alignment and Window, and a source rectangle inside the
  // crop as the section Derived values gives it, within the reduced size
  function automatic logic frame_ok(
      input fmt_e fmt, input logic field_fetch, input logic [COORD_W-1:0] crop_x,
      input logic [COORD_W-1:0] crop_y, input logic [COORD_W-1:0] crop_w,
      input logic [COORD_W-1:0] crop_h, input logic [COORD_W-1:0] src_x,
      input logic [COORD_W-1:0] src_y, input logic [COORD_W-1:0] src_w,
      input logic [COORD_W-1:0] src_h, input logic [AXI_ADDR_W-1:0] base,
      input logic [PITCH_W-1:0] pitch);
    logic ok;
    ok = fmt <= FMT_P010 && !(field_fetch && two_plane(fmt));
    ok = ok && crop_w != '0 && crop_h != '0 && crop_w <= COORD_W'(MAX_LINE_PIXELS);
    ok = ok && 32'(crop_x) + 32'(crop_w) <= 65535 && 32'(crop_y) + 32'(crop_h) <= 65535;
    ok = ok && src_w != '0 && src_h != '0 && src_x >= crop_x && src_y >= crop_y;
    ok = ok && 32'(src_x) + 32'(src_w) <= 32'(crop_x) + 32'(crop_w);
    if (field_fetch) begin
      ok = ok && src_y[0] == crop_y[0] && (32'(src_y - crop_y) >> 1) + 32'(src_h) <= 32'(crop_h);
    end else begin
      ok = ok && 32'(src_y) + 32'(src_h) <= 32'(crop_y) + 32'(crop_h);
    end
    ok = ok && base[BEAT_SHIFT-1:0] == '0 && pitch[BEAT_SHIFT-1:0] == '0;
    ok = ok && crop_end_of(fmt, crop_x, crop_w) <= WIDE_W'(pitch);
    ok = ok && 32'(pitch) < PITCH_LIMIT &&
        WIDE_W'(crop_y) + times_step(WIDE_W'(crop_h), field_fetch) <= WIDE_W'(ROW_LIMIT);
    return ok;
  endfunction

  // Settings of the start
  logic [   PITCH_W-1:0] cfg_pitch;
  logic [AXI_ADDR_W-1:0] cfg_base;
  logic                  cfg_used;

  assign cfg_pitch = CHROMA ? i_cfg.pitch1 : i_cfg.pitch0;
  assign cfg_base  = CHROMA ? i_cfg.base1 : i_cfg.base0;
  assign cfg_used  = i_cfg.owner != OWNER_NONE && (!CHROMA || two_plane(i_cfg.fmt));

  // Start in reset, take only a valid burst, and start only with settings
  // that the checker accepts
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_take || o_valid);
    end
    // Rotated layers walk strips, which fetch_agen_strip proves
    if (i_start) begin
      assume (i_cfg.rotation == ROT_NONE);
    end
    if (i_start && i_cfg.owner != OWNER_NONE && i_cfg.vis) begin
      assume (!i_cfg.field_fetch || (!i_cfg.scale_en && !two_plane(i_cfg.fmt)));
      if (cfg_used) begin
        assume (frame_ok(
            i_cfg.fmt,
            i_cfg.field_fetch && !CHROMA,
            i_cfg.crop_x,
            i_cfg.crop_y,
            i_cfg.crop_w,
            i_cfg.crop_h,
            i_cfg.src_x,
            i_cfg.src_y,
            i_cfg.src_w,
            i_cfg.src_h,
            cfg_base,
            cfg_pitch
        ));
      end
    end
  end

  // Frame of the last start
  logic [   COORD_W-1:0] src_x_r;
  logic [   COORD_W-1:0] src_y_r;
  logic [   COORD_W-1:0] src_w_r;
  logic [   COORD_W-1:0] src_h_r;
  logic [   COORD_W-1:0] crop_x_r;
  logic [   COORD_W-1:0] crop_y_r;
  logic [   COORD_W-1:0] crop_w_r;
  logic [   COORD_W-1:0] crop_h_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [   PITCH_W-1:0] pitch_r;
  fmt_e                  fmt_r;
  logic                  field_fetch_r;
  logic                  parity_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      src_x_r <= i_cfg.src_x;
      src_y_r <= i_cfg.src_y;
      src_w_r <= i_cfg.src_w;
      src_h_r <= i_cfg.src_h;
      crop_x_r <= i_cfg.crop_x;
      crop_y_r <= i_cfg.crop_y;
      crop_w_r <= i_cfg.crop_w;
      crop_h_r <= i_cfg.crop_h;
      base_r <= cfg_base;
      pitch_r <= cfg_pitch;
      fmt_r <= i_cfg.fmt;
      field_fetch_r <= i_cfg.field_fetch && !CHROMA;
      parity_r <= i_field;
    end
  end

  // Needed bytes of a row (section Byte ranges of a row) and their beats
  logic [WIDE_W-1:0] unit_bytes;
  logic [WIDE_W-1:0] unit_first;
  logic [WIDE_W-1:0] unit_last;
  logic [WIDE_W-1:0] byte_first;
  logic [WIDE_W-1:0] byte_end;
  logic [WIDE_W-1:0] crop_end;
  logic [WIDE_W-1:0] first_beat;
  logic [WIDE_W-1:0] row_beats;

  always_comb begin
    unit_bytes = WIDE_W'(unit_bytes_of(fmt_r));
    if (by_sample_of(fmt_r)) begin
      unit_first = WIDE_W'(src_x_r) >> 1;
      unit_last  = (WIDE_W'(src_x_r) + WIDE_W'(src_w_r)) >> 1;
      if (unit_last > (WIDE_W'(crop_x_r) + WIDE_W'(crop_w_r) - 1'b1) >> 1) begin
        unit_last = (WIDE_W'(crop_x_r) + WIDE_W'(crop_w_r) - 1'b1) >> 1;
      end
    end else begin
      unit_first = WIDE_W'(src_x_r);
      unit_last  = WIDE_W'(src_x_r) + WIDE_W'(src_w_r) - 1'b1;
    end
    crop_end   = crop_end_of(fmt_r, crop_x_r, crop_w_r);
    byte_first = times_unit(unit_first, unit_bytes_of(fmt_r));
    byte_end   = times_unit(unit_last + 1'b1, unit_bytes_of(fmt_r));
    first_beat = byte_first >> BEAT_SHIFT;
    row_beats  = ((byte_end - 1'b1) >> BEAT_SHIFT) - first_beat + 1'b1;
  end

  // Rows walked and the surface window: rows from the crop's first row to its
  // last, the last one up to its needed bytes rounded up to a beat
  logic [WIDE_W-1:0] row_first;
  logic [WIDE_W-1:0] row_count;
  logic [WIDE_W-1:0] row_step;
  logic [WIDE_W-1:0] window_first;
  logic [WIDE_W-1:0] window_last;
  logic [AXI_ADDR_W-1:0] window_start;
  logic [WIDE_W-1:0] window_bytes;

  always_comb begin
    if (CHROMA) begin
      row_first = WIDE_W'(src_y_r) >> 1;
      row_count = (WIDE_W'(src_y_r) + WIDE_W'(src_h_r)) >> 1;
      if (row_count > (WIDE_W'(crop_y_r) + WIDE_W'(crop_h_r) - 1'b1) >> 1) begin
        row_count = (WIDE_W'(crop_y_r) + WIDE_W'(crop_h_r) - 1'b1) >> 1;
      end
      row_count = row_count - row_first + 1'b1;
      row_step = WIDE_W'(1);
      window_first = WIDE_W'(crop_y_r) >> 1;
      window_last = (WIDE_W'(crop_y_r) + WIDE_W'(crop_h_r) - 1'b1) >> 1;
    end else begin
      row_first = WIDE_W'(src_y_r) + WIDE_W'(field_fetch_r && parity_r);
      row_count = WIDE_W'(src_h_r);
      row_step = field_fetch_r ? WIDE_W'(2) : WIDE_W'(1);
      window_first = WIDE_W'(crop_y_r);
      window_last = WIDE_W'(crop_y_r) + times_step(WIDE_W'(crop_h_r), field_fetch_r) - 1'b1;
    end
    window_start = base_r + AXI_ADDR_W'(times_pitch(window_first, pitch_r));
    window_bytes = times_pitch(window_last - window_first, pitch_r) +
        ((crop_end + WIDE_W'(AXI_BEAT_BYTES - 1)) & ~WIDE_W'(AXI_BEAT_BYTES - 1));
  end

  // Reference walk: the generator is active from a start of a visible, walked
  // and used plane until its last row, and its position is followed from the
  // first burst on
  logic                  active_r;
  logic [           2:0] setup_r;
  logic                  running_r;
  logic [    WIDE_W-1:0] row_r;
  logic [AXI_ADDR_W-1:0] row_addr_r;
  logic [    WIDE_W-1:0] row_offset_r;
  logic [    WIDE_W-1:0] rows_left_r;
  logic [    WIDE_W-1:0] beat_r;
  logic [    WIDE_W-1:0] row;
  logic [AXI_ADDR_W-1:0] row_addr;
  logic [    WIDE_W-1:0] row_offset;
  logic [    WIDE_W-1:0] rows_left;
  logic [    WIDE_W-1:0] beat;
  logic [    WIDE_W-1:0] step_bytes;
  logic                  row_end;
  logic                  walk_end;

  assign step_bytes = times_step(WIDE_W'(pitch_r), field_fetch_r);

  always_comb begin
    if (running_r) begin
      row = row_r;
      row_addr = row_addr_r;
      row_offset = row_offset_r;
      rows_left = rows_left_r;
      beat = beat_r;
    end else begin
      row = row_first;
      row_addr = base_r + AXI_ADDR_W'(times_pitch(row_first, pitch_r));
      row_offset = times_pitch(row_first - window_first, pitch_r);
      rows_left = row_count;
      beat = '0;
    end
  end

  assign row_end  = i_take && beat + WIDE_W'(o_beats) >= row_beats;
  assign walk_end = row_end && rows_left == WIDE_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      running_r <= 1'b0;
      setup_r   <= '0;
    end else if (i_start) begin
      active_r  <= i_walk && i_cfg.vis && cfg_used;
      running_r <= 1'b0;
      setup_r   <= '0;
    end else if (i_abort || walk_end) begin
      active_r  <= 1'b0;
      running_r <= 1'b0;
    end else if (active_r && !o_valid) begin
      setup_r <= setup_r + 1'b1;
    end else if (o_valid) begin
      running_r <= 1'b1;
      row_r <= row;
      row_addr_r <= row_addr;
      row_offset_r <= row_offset;
      rows_left_r <= rows_left;
      beat_r <= beat;
      if (row_end) begin
        row_r <= row + row_step;
        row_addr_r <= row_addr + AXI_ADDR_W'(step_bytes);
        row_offset_r <= row_offset + step_bytes;
        rows_left_r <= rows_left - 1'b1;
        beat_r <= '0;
      end else if (i_take) begin
        beat_r <= beat + WIDE_W'(o_beats);
      end
    end
  end

  // Facts of the pitch product, each true for every value within its bounds.
  // The task arith and the full-width fact tasks prove them for free values;
  // the walk tasks give them to the solver at the terms where induction needs
  // them.
  function automatic logic in_rows(input logic [WIDE_W-1:0] rows);
    return (rows >> ROW_BITS) == '0;
  endfunction

  function automatic logic in_pitch(input logic [PITCH_W-1:0] pitch);
    return 32'(pitch) < (1 << PITCH_BITS) && pitch[BEAT_SHIFT-1:0] == '0;
  endfunction

  function automatic logic product_sums(input logic [WIDE_W-1:0] rows,
                                        input logic [WIDE_W-1:0] part,
                                        input logic [PITCH_W-1:0] pitch);
    return !in_rows(rows) || part > rows ||
        times_pitch(rows - part, pitch) + times_pitch(part, pitch) == times_pitch(rows, pitch);
  endfunction

  function automatic logic product_steps(input logic [WIDE_W-1:0] rows, input logic field_fetch,
                                         input logic [PITCH_W-1:0] pitch);
    return !in_rows(rows) || !in_rows(rows + times_step(WIDE_W'(1), field_fetch)) ||
        !in_pitch(pitch) || times_pitch(rows + times_step(WIDE_W'(1), field_fetch), pitch) ==
        times_pitch(rows, pitch) + times_step(WIDE_W'(pitch), field_fetch);
  endfunction

  function automatic logic product_ordered(
      input logic [WIDE_W-1:0] low, input logic [WIDE_W-1:0] high, input logic [PITCH_W-1:0] pitch);
    return high >= WIDE_W'(ROW_LIMIT) || low > high ||
        times_pitch(low, pitch) <= times_pitch(high, pitch);
  endfunction

  // A product is whole beats, and below the row limit times the pitch limit
  function automatic logic product_range(input logic [WIDE_W-1:0] rows,
                                         input logic [PITCH_W-1:0] pitch);
    logic whole_beats;
    logic below_limit;
    whole_beats = pitch[BEAT_SHIFT-1:0] != '0 ||
        (times_pitch(rows, pitch) & WIDE_W'(AXI_BEAT_BYTES - 1)) == '0;
    below_limit = rows >= WIDE_W'(ROW_LIMIT) || 32'(pitch) >= (1 << PITCH_BITS) ||
        times_pitch(rows, pitch) < WIDE_W'(ROW_LIMIT) << PITCH_BITS;
    return whole_beats && below_limit;
  endfunction

  // The generator forms its row offset from a byte product at the address
  // width, which must equal the product's beats within the address space
  function automatic logic offset_exact(input logic [POS_W-1:0] rows,
                                        input logic [PITCH_W-1:0] pitch);
    return !in_rows(WIDE_W'(rows)) || !in_pitch(pitch) ||
        BEAT_ADDR_W'((AXI_ADDR_W'(rows) * AXI_ADDR_W'(pitch)) >> BEAT_SHIFT) ==
        BEAT_ADDR_W'(AXI_ADDR_W'(times_pitch(WIDE_W'(rows), pitch)) >> BEAT_SHIFT);
  endfunction

  // Two products of one pitch are equal when their rows are, and differ by
  // the row step when their rows differ by one step
  function automatic logic product_follows(
      input logic [WIDE_W-1:0] rows, input logic [WIDE_W-1:0] last_rows,
      input logic [PITCH_W-1:0] pitch, input logic [PITCH_W-1:0] last_pitch,
      input logic field_fetch, input logic [WIDE_W-1:0] product,
      input logic [WIDE_W-1:0] last_product);
    return pitch != last_pitch || !in_pitch(pitch) ||
        ((rows != last_rows || product == last_product) &&
         (rows != last_rows + times_step(WIDE_W'(1), field_fetch) ||
          product == last_product + times_step(WIDE_W'(pitch), field_fetch)));
  endfunction

  sums_hold :
  assert property (@(posedge i_clk) !ARITH || product_sums(i_fact_rows, i_fact_part, i_fact_pitch));

  steps_hold :
  assert property (@(posedge i_clk) !ARITH || product_steps(
      i_fact_rows, i_fact_field, i_fact_pitch
  ));

  ordered_hold :
  assert property (@(posedge i_clk) !ARITH || product_ordered(
      i_fact_part, i_fact_rows, i_fact_pitch
  ));

  exact_hold :
  assert property (@(posedge i_clk) !ARITH || offset_exact(i_fact_offset_rows, i_fact_pitch));

  // The fact holds trivially for two pitches, and for rows neither equal nor
  // one step apart, so it is proved on equal rows and on rows one step apart
  follows_hold :
  assert property (@(posedge i_clk) !ARITH || (product_follows(
      i_fact_part,
      i_fact_part,
      i_fact_pitch,
      i_fact_pitch,
      i_fact_field,
      times_pitch(
          i_fact_part, i_fact_pitch
      ),
      times_pitch(
          i_fact_part, i_fact_pitch)
  ) && product_follows(
      i_fact_part + times_step(
          WIDE_W'(1), i_fact_field
      ),
      i_fact_part,
      i_fact_pitch,
      i_fact_pitch,
      i_fact_field,
      times_pitch(
          i_fact_part + times_step(WIDE_W'(1), i_fact_field), i_fact_pitch
      ),
      times_pitch(
          i_fact_part, i_fact_pitch)
  )));

  range_hold :
  assert property (@(posedge i_clk) !ARITH || (product_range(
      i_fact_part, i_fact_pitch
  ) && product_range(
      i_fact_rows - i_fact_part, i_fact_pitch
  )));

  // Operands and values of the products one cycle back
  logic [PITCH_W-1:0] last_pitch_r;
  logic [4:0][WIDE_W-1:0] last_rows_r;
  logic [4:0][WIDE_W-1:0] last_product_r;
  logic [4:0][WIDE_W-1:0] product_rows;

  assign product_rows[0] = window_first;
  assign product_rows[1] = window_last - window_first;
  assign product_rows[2] = row_first;
  assign product_rows[3] = row_first - window_first;
  assign product_rows[4] = row - window_first;

  always_ff @(posedge i_clk) begin
    last_pitch_r <= pitch_r;
    for (int term = 0; term < 5; term++) begin
      last_rows_r[term] <= product_rows[term];
      last_product_r[term] <= times_pitch(product_rows[term], pitch_r);
    end
  end

  always_comb begin
    if (LEMMAS) begin
      assume (product_sums(row_first, window_first, pitch_r));
      assume (product_steps(row - window_first, field_fetch_r, pitch_r));
      assume (product_ordered(row - window_first, window_last - window_first, pitch_r));
      assume (offset_exact(i_state_row_first, i_state_pitch));
    end

    // Each product against its own value one cycle back, the products of two
    // terms whose rows can be equal, and the range of each
    if (LINKS) begin
      for (int term = 0; term < 5; term++) begin
        if (started_r) begin
          assume (product_follows(
              product_rows[term],
              last_rows_r[term],
              pitch_r,
              last_pitch_r,
              field_fetch_r,
              times_pitch(
                  product_rows[term], pitch_r
              ),
              last_product_r[term]
          ));
        end
        assume (product_range(product_rows[term], pitch_r));
      end
      assume (product_follows(
          WIDE_W'(i_state_row_first),
          row_first,
          i_state_pitch,
          pitch_r,
          field_fetch_r,
          times_pitch(
              WIDE_W'(i_state_row_first), i_state_pitch
          ),
          times_pitch(
              row_first, pitch_r)
      ));
      assume (product_follows(
          row - window_first,
          row_first - window_first,
          pitch_r,
          pitch_r,
          field_fetch_r,
          times_pitch(
              row - window_first, pitch_r
          ),
          times_pitch(
              row_first - window_first, pitch_r)
      ));
      assume (product_range(WIDE_W'(i_state_row_first), i_state_pitch));
    end
  end

  // The generator's row offset is the beats of the product of the first row
  // and the pitch it held one cycle earlier
  logic [  POS_W-1:0] last_state_row_first_r;
  logic [PITCH_W-1:0] last_state_pitch_r;

  always_ff @(posedge i_clk) begin
    last_state_row_first_r <= i_state_row_first;
    last_state_pitch_r <= i_state_pitch;
  end

  offset_follows :
  assert property (@(posedge i_clk) !OFFSET || !started_r || !in_pitch(
      last_state_pitch_r
  ) || {i_state_row_offset, BEAT_SHIFT'(0)} == AXI_ADDR_W'(times_pitch(
      WIDE_W'(last_state_row_first_r), last_state_pitch_r
  )));

  // Burst in bytes
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [AXI_ADDR_W-1:0] burst_offset;
  logic [    WIDE_W-1:0] burst_bytes;

  assign burst_addr   = {o_beat_addr, BEAT_SHIFT'(0)};
  assign burst_offset = burst_addr - window_start;
  assign burst_bytes  = WIDE_W'(o_beats) << BEAT_SHIFT;

  // Every burst lies inside the plane's surface window
  burst_in_window :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      WIDE_W'(burst_offset) + burst_bytes <= window_bytes);

  // and inside one 128-byte block, so never across 4 KB
  burst_in_block :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      (o_beats != '0 && 32'(burst_addr[BEAT_SHIFT+:2]) + 32'(o_beats) <= AXI_MAX_BEATS));

  // Active exactly while the reference walks
  active_follows :
  assert property (@(posedge i_clk) !check_walk ||
      (o_active == active_r && (!running_r || o_valid) && 32'(i_state_state) < 3 &&
       i_state_strip_state == '0));

  // The walk issues the beats of each row in order, row after row
  burst_follows :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      (row_addr[BEAT_SHIFT-1:0] == '0 &&
       burst_addr == row_addr + AXI_ADDR_W'((first_beat + beat) << BEAT_SHIFT) &&
       beat < row_beats && beat + WIDE_W'(o_beats) <= row_beats && row <= window_last &&
       row >= window_first &&
       row_offset == times_pitch(
      row - window_first, pitch_r
  ) && AXI_ADDR_W'(row_offset) + window_start == row_addr && rows_left != '0 && row + times_step(
      rows_left - 1'b1, field_fetch_r
  ) <= window_last));

  // The burst measured from the window start without the address wrap: its
  // offset, the needed bytes of its row and its end
  burst_offset_follows :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      burst_offset == AXI_ADDR_W'(row_offset + ((first_beat + beat) << BEAT_SHIFT)));

  row_in_crop :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      (first_beat + row_beats) << BEAT_SHIFT <=
      ((crop_end + WIDE_W'(AXI_BEAT_BYTES - 1)) & ~WIDE_W'(AXI_BEAT_BYTES - 1)));

  burst_in_rows :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      row_offset + ((first_beat + beat + WIDE_W'(o_beats)) << BEAT_SHIFT) <= window_bytes);

  // The frame walked is one that the checker accepts
  frame_accepted :
  assert property (@(posedge i_clk) !check_walk || !active_r || (frame_ok(
      fmt_r,
      field_fetch_r,
      crop_x_r,
      crop_y_r,
      crop_w_r,
      crop_h_r,
      src_x_r,
      src_y_r,
      src_w_r,
      src_h_r,
      base_r,
      pitch_r
  ) && (!CHROMA || (two_plane(
      fmt_r
  ) && !field_fetch_r))));

  // Generator state matches the reference
  state_follows :
  assert property (@(posedge i_clk) !check_walk || !o_active ||
      (i_state_src_x == src_x_r && i_state_src_y == src_y_r && i_state_src_w == src_w_r &&
       i_state_src_h == src_h_r && i_state_crop_x == crop_x_r && i_state_crop_y == crop_y_r &&
       i_state_crop_w == crop_w_r && i_state_crop_h == crop_h_r &&
       i_state_base_beat == base_r[AXI_ADDR_W-1:BEAT_SHIFT] && i_state_pitch == pitch_r &&
       WIDE_W'(i_state_unit_bytes) == unit_bytes && i_state_by_sample == by_sample_of(
      fmt_r
  ) && i_state_field_fetch == field_fetch_r && i_state_parity == parity_r &&
      (o_valid || (i_state_step == setup_r && 32'(setup_r) < 7))));

  // Setup pipeline values, each from the step that has it on
  logic [2:0] step;
  logic [AXI_ADDR_W-1:0] first_row_addr;

  assign step = o_valid ? 3'd7 : i_state_step;
  assign first_row_addr = base_r + AXI_ADDR_W'(times_pitch(row_first, pitch_r));

  setup_follows :
  assert property (@(posedge i_clk) !check_walk || !o_active ||
      ((step < 3'd1 || (i_state_x_end == POS_W'(src_x_r) + POS_W'(src_w_r) &&
        i_state_x_last == POS_W'(src_x_r) + POS_W'(src_w_r) - 1'b1 &&
        i_state_crop_x_last == POS_W'(crop_x_r) + POS_W'(crop_w_r) - 1'b1 &&
        (!CHROMA || (i_state_y_end == POS_W'(src_y_r) + POS_W'(src_h_r) &&
         i_state_crop_y_last == POS_W'(crop_y_r) + POS_W'(crop_h_r) - 1'b1)))) &&
       (step < 3'd2 || (WIDE_W'(i_state_unit_first) == unit_first &&
        WIDE_W'(i_state_unit_last) == unit_last && WIDE_W'(i_state_row_first) == row_first &&
        (!CHROMA || WIDE_W'(i_state_row_last) == row_first + row_count - 1'b1))) &&
       (step < 3'd3 || (WIDE_W'(i_state_byte_first) == byte_first &&
        WIDE_W'(i_state_byte_last) == byte_end - 1'b1 && WIDE_W'(i_state_rows) == row_count)) &&
       (step < 3'd4 || (WIDE_W'(i_state_first_beat) == first_beat &&
        WIDE_W'(i_state_row_beats) == row_beats &&
        WIDE_W'(i_state_step_beats) == step_bytes >> BEAT_SHIFT &&
        {i_state_row_offset, BEAT_SHIFT'(0)} == AXI_ADDR_W'(times_pitch(
      row_first, pitch_r
  )))) && (step < 3'd5 || {i_state_row_beat, BEAT_SHIFT'(0)} == first_row_addr) &&
      (step < 3'd6 || o_valid ||
       burst_addr == first_row_addr + AXI_ADDR_W'(first_beat << BEAT_SHIFT))));

  walk_follows :
  assert property (@(posedge i_clk) !check_walk || !o_valid ||
      (WIDE_W'(i_state_row_left) == row_beats - beat && WIDE_W'(i_state_rows_left) == rows_left &&
       WIDE_W'(i_state_row_beats) == row_beats &&
       {i_state_next_row, BEAT_SHIFT'(0)} ==
       row_addr + AXI_ADDR_W'(step_bytes) + AXI_ADDR_W'(first_beat << BEAT_SHIFT)));

endmodule
