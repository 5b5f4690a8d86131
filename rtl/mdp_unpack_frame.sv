// Unpacker frame constants

module mdp_unpack_frame
  import mdp_pkg::*;
#(
    parameter  int unsigned OUT_PPC  = 2,
    localparam int unsigned OFFSET_W = $clog2(AXI_BEAT_BYTES),
    localparam int unsigned SIZE_W   = OFFSET_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  layer_cfg_t                i_cfg,
    input  logic                      i_start,
    output fmt_e                      o_fmt,
    output logic                      o_premult,
    output logic                      o_linear,
    output logic                      o_odd_x,
    output logic                      o_odd_y,
    output logic       [         2:0] o_pixel_bytes,
    output logic                      o_planar,
    output logic                      o_yuv,
    output logic                      o_index,
    output logic                      o_wide,
    output logic                      o_swap,
    output logic                      o_frame_ok,
    output logic       [OFFSET_W-1:0] o_head0,
    output logic       [ COORD_W-1:0] o_last_word0,
    output logic       [ COORD_W-1:0] o_last_group,
    output logic       [ COORD_W-1:0] o_last_row,
    output logic       [  SIZE_W-1:0] o_step0,
    output logic       [  SIZE_W-1:0] o_window0,
    output logic       [ OUT_PPC-1:0] o_last_pv,
    output logic       [ COORD_W-1:0] o_row_max,
    output logic       [ COORD_W-1:0] o_last_row1,
    output logic       [OFFSET_W-1:0] o_head1,
    output logic       [ COORD_W-1:0] o_last_word1,
    output logic       [ COORD_W-1:0] o_last_group1,
    output logic       [         2:0] o_edge_slot
);

  localparam bit IS_VIDEO = OUT_PPC == VIDEO_PPC;
  localparam int unsigned PPC_SHIFT = $clog2(OUT_PPC);
  localparam int unsigned BYTES_W = COORD_W + 3;
  localparam int unsigned SLOTS = VIDEO_PPC / 2 + 1;

  // ---------------------------------------------------------------------------
  // Frame settings

  fmt_e                             fmt_r;
  logic                             premult_r;
  logic                             linear_r;
  logic                             shown_r;
  logic                             rotated_r;
  logic [COORD_W-1:0]               src_x_r;
  logic [COORD_W-1:0]               src_y_r;
  logic [COORD_W-1:0]               src_w_r;
  logic [COORD_W-1:0]               src_h_r;
  logic [COORD_W-1:0]               crop_x_r;
  logic [COORD_W-1:0]               crop_y_r;
  logic [COORD_W-1:0]               crop_w_r;
  logic [COORD_W-1:0]               crop_h_r;
  logic [        1:0][OFFSET_W-1:0] walk_head_r;

  // Latch the configuration so that a commit never changes a running frame
  // Take the crop of the rotated image, equal to the surface's crop without
  // rotation. The buffer drops only whole words of a pass's head, so a row of
  // a rotated plane starts at the head's offset within its first word.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fmt_r          <= i_cfg.fmt;
      premult_r      <= i_cfg.premult;
      linear_r       <= i_cfg.chroma_interp;
      shown_r        <= i_cfg.vis && (i_cfg.owner != OWNER_NONE);
      rotated_r      <= i_cfg.rotation != ROT_NONE;
      src_x_r        <= i_cfg.src_x;
      src_y_r        <= i_cfg.src_y;
      src_w_r        <= i_cfg.src_w;
      src_h_r        <= i_cfg.src_h;
      crop_x_r       <= i_cfg.vcrop_x;
      crop_y_r       <= i_cfg.vcrop_y;
      crop_w_r       <= i_cfg.vcrop_w;
      crop_h_r       <= i_cfg.vcrop_h;
      walk_head_r[0] <= i_cfg.walk[0].head[OFFSET_W-1:0];
      walk_head_r[1] <= i_cfg.walk[1].head[OFFSET_W-1:0];
    end
  end

  // Only the format, geometry, walk heads and flags of the bank matter here
  logic unused_cfg;
  assign unused_cfg = ^{
    i_cfg.field_fetch,
    i_cfg.zorder,
    i_cfg.alpha_mode,
    i_cfg.src_key_en,
    i_cfg.dst_key_en,
    i_cfg.global_alpha,
    i_cfg.csc_en,
    i_cfg.scale_en,
    i_cfg.base0,
    i_cfg.base1,
    i_cfg.pitch0,
    i_cfg.pitch1,
    i_cfg.crop_x,
    i_cfg.crop_y,
    i_cfg.crop_w,
    i_cfg.crop_h,
    i_cfg.win_x,
    i_cfg.win_y,
    i_cfg.win_w,
    i_cfg.win_h,
    i_cfg.src_key,
    i_cfg.dst_key,
    i_cfg.fill_color,
    i_cfg.ring,
    i_cfg.fetch_budget,
    i_cfg.hstep,
    i_cfg.vstep,
    i_cfg.hphase,
    i_cfg.vphase,
    i_cfg.csc,
    i_cfg.range_map,
    i_cfg.vis_x0,
    i_cfg.vis_x1,
    i_cfg.vis_y0,
    i_cfg.vis_y1,
    i_cfg.src_hphase,
    i_cfg.src_vphase,
    i_cfg.walk[0].strip_first,
    i_cfg.walk[0].strips,
    i_cfg.walk[0].tile_first,
    i_cfg.walk[0].tiles,
    i_cfg.walk[0].line_first,
    i_cfg.walk[0].lines,
    i_cfg.walk[0].head[TILE_OFFSET_W-1:OFFSET_W],
    i_cfg.walk[0].tail,
    i_cfg.walk[1].strip_first,
    i_cfg.walk[1].strips,
    i_cfg.walk[1].tile_first,
    i_cfg.walk[1].tiles,
    i_cfg.walk[1].line_first,
    i_cfg.walk[1].lines,
    i_cfg.walk[1].head[TILE_OFFSET_W-1:OFFSET_W],
    i_cfg.walk[1].tail
  };

  // Classify the format
  logic fmt_packed422;
  logic fmt_planar;
  logic fmt_yuv;
  logic fmt_index;
  logic fmt_wide;
  logic fmt_swap;
  logic fmt_supported;
  logic [2:0] pixel_bytes;

  assign fmt_packed422 = (fmt_r == FMT_UYVY) || (fmt_r == FMT_YUY2);
  assign fmt_planar = (fmt_r == FMT_NV12) || (fmt_r == FMT_NV21) || (fmt_r == FMT_P010);
  assign fmt_yuv = fmt_packed422 || fmt_planar;
  assign fmt_index = fmt_r == FMT_INDEX8;
  assign fmt_wide = fmt_r == FMT_P010;
  assign fmt_swap = fmt_r == FMT_NV21;

  always_comb begin
    pixel_bytes = fmt_size(fmt_r).pixel_bytes;
    if (IS_VIDEO) begin
      fmt_supported = (fmt_r <= FMT_P010) && !fmt_index;
    end else begin
      fmt_supported = fmt_r <= FMT_INDEX8;
    end
  end

  // ---------------------------------------------------------------------------
  // Derived frame constants
  // Each register below takes at most one add from registers before it. The
  // inputs are constant from the start on and the longest chain is seven
  // registers deep, so every value has settled when the unpacker's setup
  // cycles have passed and stays stable while the frame runs.

  logic [OFFSET_W-1:0] x_head_r;
  logic [ BYTES_W-1:0] w_bytes_r;
  logic [   COORD_W:0] x_limit_r;
  logic [   COORD_W:0] y_limit_r;
  logic [   COORD_W:0] x_end_r;
  logic [   COORD_W:0] y_end_r;
  logic [ COORD_W-1:0] last_group_r;
  logic [ COORD_W-1:0] last_row_r;
  logic [ OUT_PPC-1:0] last_pv_r;
  logic                frame_ok_r;
  logic [ COORD_W-1:0] chroma_first_r;
  logic [ COORD_W-1:0] chroma_limit_r;
  logic [ COORD_W-1:0] row_limit_r;
  logic [ COORD_W-1:0] row_first_r;
  logic [ COORD_W-1:0] chroma_last_r;
  logic [ COORD_W-1:0] row_last_r;
  logic [ COORD_W-1:0] sample_last_r;
  logic [ BYTES_W-1:0] len0_r;
  logic [ BYTES_W-1:0] head_len0_r;
  logic [OFFSET_W-1:0] head0_r;
  logic [ COORD_W-1:0] last_word0_r;
  logic [  SIZE_W-1:0] step0_r;
  logic [  SIZE_W-1:0] window0_r;

  always_ff @(posedge i_clk) begin
    // Multiply by the pixel size, keeping only the offset of the first byte
    case (pixel_bytes)
      3'd4: begin
        x_head_r  <= {src_x_r[OFFSET_W-3:0], 2'b00};
        w_bytes_r <= BYTES_W'({src_w_r, 2'b00});
      end
      3'd3: begin
        x_head_r  <= {src_x_r[OFFSET_W-2:0], 1'b0} + src_x_r[OFFSET_W-1:0];
        w_bytes_r <= BYTES_W'({src_w_r, 1'b0}) + BYTES_W'(src_w_r);
      end
      3'd2: begin
        x_head_r  <= {src_x_r[OFFSET_W-2:0], 1'b0};
        w_bytes_r <= BYTES_W'({src_w_r, 1'b0});
      end
      default: begin
        x_head_r  <= src_x_r[OFFSET_W-1:0];
        w_bytes_r <= BYTES_W'(src_w_r);
      end
    endcase

    // Bound the crop and the source rectangle
    x_limit_r <= {1'b0, crop_x_r} + {1'b0, crop_w_r};
    y_limit_r <= {1'b0, crop_y_r} + {1'b0, crop_h_r};
    x_end_r <= {1'b0, src_x_r} + {1'b0, src_w_r};
    y_end_r <= {1'b0, src_y_r} + {1'b0, src_h_r};
    last_group_r <= (src_w_r - 1'b1) >> PPC_SHIFT;
    last_row_r <= src_h_r - 1'b1;
    frame_ok_r <= shown_r && fmt_supported && (src_w_r != '0) && (src_h_r != '0);
    if (src_w_r[PPC_SHIFT-1:0] == '0) begin
      last_pv_r <= '1;
    end else begin
      last_pv_r <= OUT_PPC'((1 << src_w_r[PPC_SHIFT-1:0]) - 1);
    end

    // Find the chroma samples and rows in use
    chroma_limit_r <= COORD_W'((x_limit_r - 1'b1) >> 1);
    row_limit_r <= COORD_W'((y_limit_r - 1'b1) >> 1);
    chroma_first_r <= src_x_r >> 1;
    row_first_r <= src_y_r >> 1;
    chroma_last_r <= (COORD_W'(x_end_r >> 1) < chroma_limit_r) ? COORD_W'(x_end_r >> 1) : chroma_limit_r;
    row_last_r <= (COORD_W'(y_end_r >> 1) < row_limit_r) ? COORD_W'(y_end_r >> 1) : row_limit_r;
    sample_last_r <= chroma_last_r - chroma_first_r;

    // Place the row of plane 0 in its words
    if (rotated_r) begin
      head0_r <= walk_head_r[0];
    end else if (fmt_packed422) begin
      head0_r <= {chroma_first_r[OFFSET_W-3:0], 2'b00};
    end else begin
      head0_r <= x_head_r;
    end
    len0_r <= fmt_packed422 ? BYTES_W'({sample_last_r, 2'b00}) + BYTES_W'(4) : w_bytes_r;
    head_len0_r <= BYTES_W'(head0_r) + len0_r - 1'b1;
    last_word0_r <= COORD_W'(head_len0_r >> OFFSET_W);
    step0_r <= SIZE_W'(OUT_PPC) * SIZE_W'(pixel_bytes);
    window0_r <= SIZE_W'(OUT_PPC) * SIZE_W'(pixel_bytes) + (fmt_packed422 ? SIZE_W'(4) : '0);
  end

  assign o_fmt = fmt_r;
  assign o_premult = premult_r;
  assign o_linear = linear_r;
  assign o_odd_x = src_x_r[0];
  assign o_odd_y = src_y_r[0];
  assign o_pixel_bytes = pixel_bytes;
  assign o_planar = fmt_planar;
  assign o_yuv = fmt_yuv;
  assign o_index = fmt_index;
  assign o_wide = fmt_wide;
  assign o_swap = fmt_swap;
  assign o_frame_ok = frame_ok_r;
  assign o_head0 = head0_r;
  assign o_last_word0 = last_word0_r;
  assign o_last_group = last_group_r;
  assign o_last_row = last_row_r;
  assign o_step0 = step0_r;
  assign o_window0 = window0_r;
  assign o_last_pv = last_pv_r;

  // ---------------------------------------------------------------------------
  // Chroma plane of video layers

  if (IS_VIDEO) begin : g_chroma
    logic [ COORD_W-1:0] row_max_r;
    logic [ COORD_W-1:0] last_row1_r;
    logic [ BYTES_W-1:0] len1_r;
    logic [OFFSET_W-1:0] head1_r;
    logic [ BYTES_W-1:0] head_len1_r;
    logic [ COORD_W-1:0] last_word1_r;
    logic [ COORD_W-1:0] last_group1_r;
    logic [   COORD_W:0] edge_r;
    logic [         2:0] edge_slot_r;

    // Place the chroma rows and find the one-past-last chroma slot
    always_ff @(posedge i_clk) begin
      row_max_r <= row_limit_r - row_first_r;
      last_row1_r <= row_last_r - row_first_r;
      len1_r <= fmt_wide ? BYTES_W'({sample_last_r, 2'b00}) + BYTES_W'(4) :
          BYTES_W'({sample_last_r, 1'b0}) + BYTES_W'(2);
      if (rotated_r) begin
        head1_r <= walk_head_r[1];
      end else if (fmt_wide) begin
        head1_r <= {chroma_first_r[OFFSET_W-3:0], 2'b00};
      end else begin
        head1_r <= {chroma_first_r[OFFSET_W-2:0], 1'b0};
      end
      head_len1_r <= BYTES_W'(head1_r) + len1_r - 1'b1;
      last_word1_r <= COORD_W'(head_len1_r >> OFFSET_W);
      last_group1_r <= sample_last_r >> 3;
      edge_r <= {1'b0, sample_last_r} + 1'b1 - {last_group_r[COORD_W-3:0], 2'b00};
      edge_slot_r <= (edge_r != '0 && edge_r < (COORD_W + 1)'(SLOTS)) ? edge_r[2:0] : 3'd0;
    end

    assign o_row_max = row_max_r;
    assign o_last_row1 = last_row1_r;
    assign o_head1 = head1_r;
    assign o_last_word1 = last_word1_r;
    assign o_last_group1 = last_group1_r;
    assign o_edge_slot = edge_slot_r;
  end else begin : g_no_chroma
    assign o_row_max = '0;
    assign o_last_row1 = '0;
    assign o_head1 = '0;
    assign o_last_word1 = '0;
    assign o_last_group1 = '0;
    assign o_edge_slot = '0;

    // Graphics layers have no chroma plane
    logic unused_chroma;
    assign unused_chroma = ^{row_limit_r, row_first_r, row_last_r, walk_head_r[1]};
  end

  // ---------------------------------------------------------------------------
  // Assertions

  frame_settings_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_start
  ) |-> $stable(
      {
        fmt_r,
        shown_r,
        rotated_r,
        src_x_r,
        src_y_r,
        src_w_r,
        src_h_r,
        crop_x_r,
        crop_y_r,
        crop_w_r,
        crop_h_r,
        walk_head_r
      }
  ));

  frame_rotated_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_cfg.vis && (i_cfg.owner != OWNER_NONE) && (i_cfg.rotation != ROT_NONE) |->
      (i_cfg.rotation != ROT_180) && !(i_cfg.fmt inside {FMT_RGB888, FMT_UYVY, FMT_YUY2}));

endmodule
