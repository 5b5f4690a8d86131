// Checker engine for one layer

module mdp_regs_check_layer
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  layer_cfg_t                i_cfg,
    input  logic                      i_video,
    input  logic                      i_owner_wb,
    input  logic       [ COORD_W-1:0] i_area_w,
    input  logic       [ COORD_W-1:0] i_area_h,
    input  logic       [BUDGET_W-1:0] i_line_budget,
    output logic                      o_done,
    output derived_t                  o_derived,
    output logic       [  RULE_W-1:0] o_fail
);

  // Widths of the intermediate values
  localparam int unsigned X_W = COORD_W + 2;
  localparam int unsigned MUL_A_W = COORD_W;
  localparam int unsigned PROD_W = MUL_A_W + STEP_W;
  localparam int unsigned POS_W = PROD_W + 2;
  localparam int unsigned FLOOR_W = POS_W - STEP_FRAC_W + 1;
  localparam int unsigned BYTE_W = X_W + 4;
  localparam int unsigned RSTEP_W = 4;
  localparam int unsigned HALF_PHASE_W = PHASE_W - STEP_FRAC_W;

  // Signed constants, so that no operand turns an expression unsigned
  localparam logic signed [X_W-1:0] X_ONE = X_W'(1);
  localparam logic signed [X_W-1:0] X_S16_MAX = X_W'(16'h7FFF);

  // Largest crop end of rule 8
  localparam logic [X_W:0] SPAN_MAX = (X_W + 1)'(16'hFFFF);

  logic [CHK_STEP_W-1:0] step_r;
  logic step_run_r;

  // Latched inputs
  // Only some fields of the latched bank are checked, and synthesis drops
  // the flops of the others.
  // verilator lint_off UNUSEDSIGNAL
  layer_cfg_t cfg_r;
  // verilator lint_on UNUSEDSIGNAL
  logic video_r;
  logic owner_wb_r;
  logic signed [X_W-1:0] win_x_r;
  logic signed [X_W-1:0] win_y_r;
  logic signed [X_W-1:0] area_w_r;
  logic signed [X_W-1:0] area_h_r;
  logic [BUDGET_W-1:0] line_budget_r;
  fmt_class_e fmt_class_r;
  logic [2:0] bpp_r;
  logic wide_sample_r;
  logic used0_r;
  logic used1_r;

  // Rotated image
  logic rotated;
  logic [COORD_W:0] cols;
  logic [COORD_W-1:0] vcrop_x;
  logic [COORD_W-1:0] vcrop_y;
  logic [COORD_W-1:0] vcrop_w;
  logic [COORD_W-1:0] vcrop_h;
  logic [X_W-1:0] pass_pixels;
  tile_walk_t [1:0] walk;
  logic rot_fail_pitch;
  logic rot_fail_rotation;
  logic rot_fail_strips;

  // Fetch and line work
  logic fail_fetch;
  logic fail_work;

  // Window and crop
  logic signed [X_W-1:0] wend_x_r;
  logic signed [X_W-1:0] wend_y_r;
  logic signed [X_W-1:0] vis_x0_r;
  logic signed [X_W-1:0] vis_y0_r;
  logic signed [X_W-1:0] vis_x1_r;
  logic signed [X_W-1:0] vis_y1_r;
  logic signed [X_W-1:0] crop_xe_r;
  logic [X_W:0] span_xe_r;
  logic [X_W:0] span_ye_r;
  logic signed [X_W-1:0] crop_w_m1_r;
  logic signed [X_W-1:0] crop_h_m1_r;
  logic signed [X_W-1:0] crop_last_r;
  logic signed [X_W-1:0] crop_cs_end_r;
  logic [BYTE_W-1:0] crop_xe3_r;
  logic [RSTEP_W-1:0] rows0_r;
  logic [RSTEP_W-1:0] rows1_r;
  logic vis_area_r;
  logic signed [X_W-1:0] j0_r;
  logic signed [X_W-1:0] j1_r;
  logic signed [X_W-1:0] i0_r;
  logic signed [X_W-1:0] i1_r;
  logic signed [X_W-1:0] vis_w_r;
  logic signed [BYTE_W-1:0] pitch_end0_r;
  logic signed [BYTE_W-1:0] pitch_end1_r;

  // Rules found early
  logic fail_format_r;
  logic fail_scale_r;
  logic fail_align_r;
  logic fail_window_r;
  logic fail_ring_r;
  logic fail_thresh_r;
  logic fail_pitch_r;

  // Scaled positions
  logic [PROD_W-1:0] prod_h0;
  logic [PROD_W-1:0] prod_h1;
  logic [PROD_W-1:0] prod_v0;
  logic [PROD_W-1:0] prod_v1;
  logic mul_busy_h0;
  logic mul_busy_h1;
  logic mul_busy_v0;
  logic mul_busy_v1;
  logic signed [POS_W-1:0] pos_h0_r;
  logic signed [POS_W-1:0] pos_h1_r;
  logic signed [POS_W-1:0] pos_v0_r;
  logic signed [POS_W-1:0] pos_v1_r;
  logic signed [FLOOR_W-1:0] first_h_r;
  logic signed [FLOOR_W-1:0] last_h_r;
  logic signed [FLOOR_W-1:0] first_v_r;
  logic signed [FLOOR_W-1:0] last_v_r;
  logic signed [FLOOR_W-1:0] a_h_r;
  logic signed [FLOOR_W-1:0] b_h_r;
  logic signed [FLOOR_W-1:0] a_v_r;
  logic signed [FLOOR_W-1:0] b_v_r;
  logic signed [FLOOR_W-1:0] diff_h_r;
  logic signed [FLOOR_W-1:0] diff_v_r;
  logic signed [X_W-1:0] src_x_r;
  logic [COORD_W-1:0] src_y_r;
  logic [X_W-1:0] src_w_r;
  logic [COORD_W-1:0] src_h_r;
  logic signed [PHASE_W-1:0] src_hphase_r;
  logic signed [PHASE_W-1:0] src_vphase_r;
  logic vis_r;

  // Advance the step counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= '0;
      step_run_r <= 1'b0;
    end else if (i_start) begin
      step_r     <= CHK_WINDOW;
      step_run_r <= 1'b1;
    end else if (step_run_r) begin
      step_r     <= step_r + 1'b1;
      step_run_r <= step_r != CHK_DONE;
    end
  end

  assign o_done = step_run_r && (step_r == CHK_DONE);

  // Latch the layer
  // A write-back layer is placed in an area that is its own window.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cfg_r         <= i_cfg;
      video_r       <= i_video;
      owner_wb_r    <= i_owner_wb;
      line_budget_r <= i_line_budget;
      if (i_owner_wb) begin
        win_x_r  <= '0;
        win_y_r  <= '0;
        area_w_r <= X_W'(i_cfg.win_w);
        area_h_r <= X_W'(i_cfg.win_h);
      end else begin
        win_x_r  <= X_W'(i_cfg.win_x);
        win_y_r  <= X_W'(i_cfg.win_y);
        area_w_r <= X_W'(i_area_w);
        area_h_r <= X_W'(i_area_h);
      end
    end
  end

  // Classify the format
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      wide_sample_r <= i_cfg.fmt == FMT_P010;
      used0_r <= (i_cfg.owner != OWNER_NONE) && fmt_defined(i_cfg.fmt);
      used1_r <= (i_cfg.owner != OWNER_NONE) && fmt_two_plane(i_cfg.fmt);
      bpp_r <= fmt_size(i_cfg.fmt).pixel_bytes;
      case (i_cfg.fmt)
        FMT_UYVY, FMT_YUY2: fmt_class_r <= CLASS_PAIRS;
        FMT_NV12, FMT_NV21, FMT_P010: fmt_class_r <= CLASS_PLANAR;
        default: fmt_class_r <= fmt_defined(i_cfg.fmt) ? CLASS_PACKED : CLASS_NONE;
      endcase
    end
  end

  // Derive the rotated image and the strip walk
  mdp_regs_check_rot #(
      .X_W(X_W)
  ) u_rot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg_r),
      .i_used0        (used0_r),
      .i_used1        (used1_r),
      .i_walk         (step_r == CHK_WALK),
      .i_vis          (vis_r),
      .i_src_x        (src_x_r),
      .i_src_y        (src_y_r),
      .i_src_w        (src_w_r),
      .i_src_h        (src_h_r),
      .o_rotated      (rotated),
      .o_cols         (cols),
      .o_vcrop_x      (vcrop_x),
      .o_vcrop_y      (vcrop_y),
      .o_vcrop_w      (vcrop_w),
      .o_vcrop_h      (vcrop_h),
      .o_pass_pixels  (pass_pixels),
      .o_walk         (walk),
      .o_fail_pitch   (rot_fail_pitch),
      .o_fail_rotation(rot_fail_rotation),
      .o_fail_strips  (rot_fail_strips)
  );

  // Check the fields that need no arithmetic
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_WINDOW) begin
      fail_format_r <= !fmt_defined(
          cfg_r.fmt
      ) || (!video_r && (5'(cfg_r.fmt) > 5'(FMT_INDEX8))) ||
          (video_r && (cfg_r.fmt == FMT_INDEX8)) || (cfg_r.field_fetch && fmt_two_plane(
          cfg_r.fmt
      ));
      fail_scale_r <= (cfg_r.scale_en && (!video_r || cfg_r.field_fetch ||
          (cfg_r.hstep < STEP_W'(STEP_MIN)) || (cfg_r.hstep > STEP_W'(STEP_MAX)) ||
          (cfg_r.vstep < STEP_W'(STEP_MIN)) || (cfg_r.vstep > STEP_W'(STEP_MAX)))) ||
          (!cfg_r.scale_en && ((cfg_r.win_w != vcrop_w) || (cfg_r.win_h != vcrop_h)));
      // The pitch of a tiled plane counts 128-byte units, so only its base is aligned
      fail_align_r <= (used0_r && ((cfg_r.base0[4:0] != '0) ||
          (rotated ? (cfg_r.base0[6:5] != '0) : (cfg_r.pitch0[4:0] != '0)))) ||
          (used1_r && ((cfg_r.base1[4:0] != '0) ||
          (rotated ? (cfg_r.base1[6:5] != '0) : (cfg_r.pitch1[4:0] != '0))));
      fail_ring_r <= (used0_r && ((cfg_r.ring[0].size == '0) ||
          ({1'b0, cfg_r.ring[0].base} + {1'b0, cfg_r.ring[0].size} > 7'(PBUF_SEGS)))) ||
          (used1_r && ((cfg_r.ring[1].size == '0) ||
          ({1'b0, cfg_r.ring[1].base} + {1'b0, cfg_r.ring[1].size} > 7'(PBUF_SEGS))));
      fail_thresh_r <= (used0_r && ((cfg_r.ring[0].low > cfg_r.ring[0].high) ||
          ({2'b00, cfg_r.ring[0].high} > {2'b00, cfg_r.ring[0].size, 2'b00}) ||
          (cfg_r.ring[0].urgent > cfg_r.ring[0].low))) ||
          (used1_r && ((cfg_r.ring[1].low > cfg_r.ring[1].high) ||
          ({2'b00, cfg_r.ring[1].high} > {2'b00, cfg_r.ring[1].size, 2'b00}) ||
          (cfg_r.ring[1].urgent > cfg_r.ring[1].low)));
    end
  end

  // Find the window ends
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_WINDOW) begin
      wend_x_r <= win_x_r + X_W'(cfg_r.win_w);
      wend_y_r <= win_y_r + X_W'(cfg_r.win_h);
      vis_x0_r <= (win_x_r < 0) ? '0 : win_x_r;
      vis_y0_r <= (win_y_r < 0) ? '0 : win_y_r;
      crop_xe_r <= X_W'(vcrop_x) + X_W'(vcrop_w);
      span_xe_r <= (X_W + 1)'(cfg_r.crop_x) + (X_W + 1)'(cols);
      // Bound twice the rows of a field-fetched crop, rotated or not
      span_ye_r <= (X_W + 1)'(cfg_r.crop_y) +
          (cfg_r.field_fetch ? (X_W + 1)'({cfg_r.crop_h, 1'b0}) : (X_W + 1)'(cfg_r.crop_h));
      crop_w_m1_r <= X_W'(vcrop_w) - X_ONE;
      crop_h_m1_r <= X_W'(vcrop_h) - X_ONE;
      rows0_r <= cfg_r.scale_en ? RSTEP_W'((23'(cfg_r.vstep) + 23'hFFFF) >> STEP_FRAC_W) : 4'd1;
    end
  end

  // Clip the window to the area
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_CLIP) begin
      vis_x1_r <= (wend_x_r < area_w_r) ? wend_x_r : area_w_r;
      vis_y1_r <= (wend_y_r < area_h_r) ? wend_y_r : area_h_r;
      crop_last_r <= crop_xe_r - X_ONE;
      crop_xe3_r <= BYTE_W'(crop_xe_r) + (BYTE_W'(crop_xe_r) << 1);
      rows1_r <= (rows0_r + 1'b1) >> 1;
      fail_window_r <= (cfg_r.crop_w == '0) || (cfg_r.crop_h == '0) || (cfg_r.win_w == '0) ||
          (cfg_r.win_h == '0) || (vcrop_w > COORD_W'(MAX_LINE_PIXELS)) ||
          (span_xe_r > SPAN_MAX) || (span_ye_r > SPAN_MAX) || (wend_x_r > X_S16_MAX) ||
          (wend_y_r > X_S16_MAX);
    end
  end

  // Find the window offsets of the visible edges
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_OFFSET) begin
      vis_area_r <= (vis_x0_r < vis_x1_r) && (vis_y0_r < vis_y1_r);
      j0_r <= vis_x0_r - win_x_r;
      j1_r <= vis_x1_r + ~win_x_r;
      i0_r <= vis_y0_r - win_y_r;
      i1_r <= vis_y1_r + ~win_y_r;
      vis_w_r <= vis_x1_r - vis_x0_r;
      crop_cs_end_r <= (crop_last_r >>> 1) + X_ONE;
    end
  end

  // Find the crop end of each plane for the pitch rule
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_MUL) begin
      case (fmt_class_r)
        CLASS_PACKED: begin
          case (bpp_r)
            3'd4: pitch_end0_r <= BYTE_W'(crop_xe_r) << 2;
            3'd3: pitch_end0_r <= crop_xe3_r;
            3'd2: pitch_end0_r <= BYTE_W'(crop_xe_r) << 1;
            default: pitch_end0_r <= BYTE_W'(crop_xe_r);
          endcase
        end
        CLASS_PAIRS: pitch_end0_r <= BYTE_W'(crop_cs_end_r) << 2;
        default: pitch_end0_r <= wide_sample_r ? BYTE_W'(crop_xe_r) << 1 : BYTE_W'(crop_xe_r);
      endcase
      pitch_end1_r <= BYTE_W'(crop_cs_end_r) << (wide_sample_r ? 2 : 1);
    end
    if (step_r == CHK_PITCH) begin
      fail_pitch_r <= rotated ? rot_fail_pitch :
          (used0_r && (pitch_end0_r > signed'(BYTE_W'(cfg_r.pitch0)))) ||
          (used1_r && (pitch_end1_r > signed'(BYTE_W'(cfg_r.pitch1))));
    end
  end

  // Multiply the edge offsets by the steps
  mdp_regs_mul #(
      .A_W(MUL_A_W),
      .B_W(STEP_W)
  ) u_mul_h0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (step_r == CHK_MUL),
      .i_a      (MUL_A_W'(j0_r)),
      .i_b      (cfg_r.hstep),
      .o_busy   (mul_busy_h0),
      .o_product(prod_h0)
  );

  mdp_regs_mul #(
      .A_W(MUL_A_W),
      .B_W(STEP_W)
  ) u_mul_h1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (step_r == CHK_MUL),
      .i_a      (MUL_A_W'(j1_r)),
      .i_b      (cfg_r.hstep),
      .o_busy   (mul_busy_h1),
      .o_product(prod_h1)
  );

  mdp_regs_mul #(
      .A_W(MUL_A_W),
      .B_W(STEP_W)
  ) u_mul_v0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (step_r == CHK_MUL),
      .i_a      (MUL_A_W'(i0_r)),
      .i_b      (cfg_r.vstep),
      .o_busy   (mul_busy_v0),
      .o_product(prod_v0)
  );

  mdp_regs_mul #(
      .A_W(MUL_A_W),
      .B_W(STEP_W)
  ) u_mul_v1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (step_r == CHK_MUL),
      .i_a      (MUL_A_W'(i1_r)),
      .i_b      (cfg_r.vstep),
      .o_busy   (mul_busy_v1),
      .o_product(prod_v1)
  );

  // Add the initial phases
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_POS) begin
      pos_h0_r <= POS_W'(cfg_r.hphase) + POS_W'(prod_h0);
      pos_h1_r <= POS_W'(cfg_r.hphase) + POS_W'(prod_h1);
      pos_v0_r <= POS_W'(cfg_r.vphase) + POS_W'(prod_v0);
      pos_v1_r <= POS_W'(cfg_r.vphase) + POS_W'(prod_v1);
    end
  end

  // Take the first and last taps
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_FLOOR) begin
      first_h_r <= FLOOR_W'(pos_h0_r >>> STEP_FRAC_W) - FLOOR_W'(2);
      last_h_r  <= FLOOR_W'(pos_h1_r >>> STEP_FRAC_W) + FLOOR_W'(3);
      first_v_r <= FLOOR_W'(pos_v0_r >>> STEP_FRAC_W) - FLOOR_W'(1);
      last_v_r  <= FLOOR_W'(pos_v1_r >>> STEP_FRAC_W) + FLOOR_W'(2);
    end
  end

  // Limit the taps to the crop
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_LIMIT) begin
      if (cfg_r.scale_en) begin
        a_h_r <= (first_h_r < 0) ? '0 : first_h_r;
        a_v_r <= (first_v_r < 0) ? '0 : first_v_r;
        b_h_r <= (last_h_r < FLOOR_W'(crop_w_m1_r)) ? last_h_r : FLOOR_W'(crop_w_m1_r);
        b_v_r <= (last_v_r < FLOOR_W'(crop_h_m1_r)) ? last_v_r : FLOOR_W'(crop_h_m1_r);
      end else begin
        a_h_r <= FLOOR_W'(j0_r);
        a_v_r <= FLOOR_W'(i0_r);
        b_h_r <= FLOOR_W'(j1_r);
        b_v_r <= FLOOR_W'(i1_r);
      end
    end
  end

  // Place the source rectangle
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_SRC) begin
      diff_h_r <= b_h_r - a_h_r;
      diff_v_r <= b_v_r - a_v_r;
      src_x_r <= X_W'(vcrop_x) + X_W'(a_h_r);
      src_y_r  <= vcrop_y + COORD_W'(a_v_r) + ((cfg_r.field_fetch && !cfg_r.scale_en) ?
          COORD_W'(a_v_r) : '0);
      if (cfg_r.scale_en) begin
        src_hphase_r <= {
          HALF_PHASE_W'(pos_h0_r >>> STEP_FRAC_W) - HALF_PHASE_W'(a_h_r), pos_h0_r[STEP_FRAC_W-1:0]
        };
        src_vphase_r <= {
          HALF_PHASE_W'(pos_v0_r >>> STEP_FRAC_W) - HALF_PHASE_W'(a_v_r), pos_v0_r[STEP_FRAC_W-1:0]
        };
      end else begin
        src_hphase_r <= '0;
        src_vphase_r <= '0;
      end
    end
  end

  // Size the source rectangle
  always_ff @(posedge i_clk) begin
    if (step_r == CHK_SIZE) begin
      vis_r   <= vis_area_r && (diff_h_r >= 0) && (diff_v_r >= 0);
      src_w_r <= X_W'(diff_h_r) + X_W'(1);
      src_h_r <= COORD_W'(diff_v_r) + COORD_W'(1);
    end
  end

  // Check the fetch budget and the line work
  mdp_regs_check_fetch #(
      .X_W    (X_W),
      .RSTEP_W(RSTEP_W)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (step_r),
      .i_video       (video_r),
      .i_owner_wb    (owner_wb_r),
      .i_line_budget (line_budget_r),
      .i_budget_beats(cfg_r.fetch_budget[FETCH_BUDGET_W-1:5]),
      .i_field_fetch (cfg_r.field_fetch),
      .i_fmt_class   (fmt_class_r),
      .i_bpp         (bpp_r),
      .i_wide_sample (wide_sample_r),
      .i_used0       (used0_r),
      .i_used1       (used1_r),
      .i_rows0       (rows0_r),
      .i_rows1       (rows1_r),
      .i_crop_last   (crop_last_r),
      .i_vis         (vis_r),
      .i_vis_w       (vis_w_r),
      .i_src_x       (src_x_r),
      .i_src_w       (src_w_r),
      .i_rotated     (rotated),
      .i_pass_pixels (pass_pixels),
      .i_tiles0      (walk[0].tiles),
      .i_tiles1      (walk[1].tiles),
      .o_fail_fetch  (fail_fetch),
      .o_fail_work   (fail_work)
  );

  // Outputs
  always_comb begin
    o_derived = '0;
    if (vis_r) begin
      o_derived.vis        = 1'b1;
      o_derived.vis_x0     = COORD_W'(vis_x0_r);
      o_derived.vis_x1     = COORD_W'(vis_x1_r);
      o_derived.vis_y0     = COORD_W'(vis_y0_r);
      o_derived.vis_y1     = COORD_W'(vis_y1_r);
      o_derived.src_x      = COORD_W'(src_x_r);
      o_derived.src_y      = COORD_W'(src_y_r);
      o_derived.src_w      = COORD_W'(src_w_r);
      o_derived.src_h      = COORD_W'(src_h_r);
      o_derived.src_hphase = src_hphase_r;
      o_derived.src_vphase = src_vphase_r;
    end
    o_derived.vcrop_x = vcrop_x;
    o_derived.vcrop_y = vcrop_y;
    o_derived.vcrop_w = vcrop_w;
    o_derived.vcrop_h = vcrop_h;
    o_derived.walk = walk;
    o_fail = '0;
    o_fail[RULE_FORMAT] = fail_format_r;
    o_fail[RULE_SCALE] = fail_scale_r;
    o_fail[RULE_PITCH] = fail_pitch_r;
    o_fail[RULE_ALIGN] = fail_align_r;
    o_fail[RULE_FETCH] = fail_fetch;
    o_fail[RULE_WORK] = fail_work;
    o_fail[RULE_WINDOW] = fail_window_r;
    o_fail[RULE_RINGS] = fail_ring_r;
    o_fail[RULE_THRESH] = fail_thresh_r;
    o_fail[RULE_ROTATION] = rot_fail_rotation;
    o_fail[RULE_STRIPS] = rot_fail_strips;
  end

  check_layer_products_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_run_r && (step_r == CHK_POS) |->
      !(mul_busy_h0 || mul_busy_h1 || mul_busy_v0 || mul_busy_v1));

  check_layer_step_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_run_r |-> step_r <= CHK_DONE);

endmodule
