// Pixel unpacker

module mdp_unpack
  import mdp_pkg::*;
#(
    parameter int unsigned OUT_PPC = 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  layer_cfg_t                       i_cfg,
    input  logic                             i_start,
    input  logic                             i_field,
    input  logic       [1:0]                 i_word_valid,
    output logic       [1:0]                 o_word_ready,
    input  logic       [1:0][AXI_DATA_W-1:0] i_word,
    input  clut_wr_t                         i_clut_wr,
    output logic                             o_valid,
    input  logic                             i_ready,
    output beat_t                            o_beat,
    output vbeat_t                           o_vbeat
);

  localparam bit IS_VIDEO = OUT_PPC == VIDEO_PPC;
  localparam int unsigned PPC_SHIFT = $clog2(OUT_PPC);
  localparam int unsigned WINDOW_BYTES = 4 * OUT_PPC;
  localparam int unsigned WINDOW_W = 8 * WINDOW_BYTES;
  localparam int unsigned OFFSET_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned SIZE_W = OFFSET_W + 1;
  localparam int unsigned BYTES_W = COORD_W + 3;
  localparam int unsigned SLOTS = VIDEO_PPC / 2 + 1;
  localparam int unsigned FIFO_DEPTH = 6;
  localparam int unsigned OCC_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SETUP_CYCLES = 8;
  localparam int unsigned SETUP_W = $clog2(SETUP_CYCLES);
  localparam logic [COMP_W-1:0] OPAQUE = COMP_W'(COMP_MAX);

  if (OUT_PPC != PPC && OUT_PPC != VIDEO_PPC) begin : g_bad_ppc
    $error("mdp_unpack: OUT_PPC must be PPC or VIDEO_PPC");
  end

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN
  } state_e;

  typedef struct packed {
    logic [OUT_PPC-1:0] pv;
    logic               sol;
    logic               eol;
    logic               eof;
  } tag_t;

  typedef struct packed {
    pix_t [OUT_PPC-1:0] pix;
    tag_t               tag;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Frame settings

  state_e               state_r;
  logic   [SETUP_W-1:0] setup_left_r;
  fmt_e                 fmt_r;
  logic                 premult_r;
  logic                 linear_r;
  logic                 shown_r;
  logic   [COORD_W-1:0] src_x_r;
  logic   [COORD_W-1:0] src_y_r;
  logic   [COORD_W-1:0] src_w_r;
  logic   [COORD_W-1:0] src_h_r;
  logic   [COORD_W-1:0] crop_x_r;
  logic   [COORD_W-1:0] crop_y_r;
  logic   [COORD_W-1:0] crop_w_r;
  logic   [COORD_W-1:0] crop_h_r;

  // Latch the configuration so that a commit never changes a running frame
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fmt_r     <= i_cfg.fmt;
      premult_r <= i_cfg.premult;
      linear_r  <= i_cfg.chroma_interp;
      shown_r   <= i_cfg.vis && (i_cfg.owner != OWNER_NONE);
      src_x_r   <= i_cfg.src_x;
      src_y_r   <= i_cfg.src_y;
      src_w_r   <= i_cfg.src_w;
      src_h_r   <= i_cfg.src_h;
      crop_x_r  <= i_cfg.crop_x;
      crop_y_r  <= i_cfg.crop_y;
      crop_w_r  <= i_cfg.crop_w;
      crop_h_r  <= i_cfg.crop_h;
    end
  end

  // Only the format, geometry and flags of the bank matter here
  // The fetch alone picks the rows of a field, and the checker never pairs
  // FIELD_FETCH with a two-plane format, so the parity is not needed.
  logic unused_cfg;
  assign unused_cfg = ^{
    i_field,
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
    i_cfg.rotation,
    i_cfg.vcrop_x,
    i_cfg.vcrop_y,
    i_cfg.vcrop_w,
    i_cfg.vcrop_h,
    i_cfg.walk
  };

  // Classify the format
  logic       fmt_packed422;
  logic       fmt_planar;
  logic       fmt_yuv;
  logic       fmt_index;
  logic       fmt_wide;
  logic       fmt_swap;
  logic       fmt_supported;
  logic [2:0] pixel_bytes;

  assign fmt_packed422 = (fmt_r == FMT_UYVY) || (fmt_r == FMT_YUY2);
  assign fmt_planar = (fmt_r == FMT_NV12) || (fmt_r == FMT_NV21) || (fmt_r == FMT_P010);
  assign fmt_yuv = fmt_packed422 || fmt_planar;
  assign fmt_index = fmt_r == FMT_INDEX8;
  assign fmt_wide = fmt_r == FMT_P010;
  assign fmt_swap = fmt_r == FMT_NV21;

  always_comb begin
    case (fmt_r)
      FMT_ARGB8888, FMT_ABGR8888, FMT_RGBA8888, FMT_BGRA8888, FMT_ARGB2101010: pixel_bytes = 3'd4;
      FMT_RGB888: pixel_bytes = 3'd3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_UYVY, FMT_YUY2, FMT_P010: pixel_bytes = 3'd2;
      default: pixel_bytes = 3'd1;
    endcase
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
  // registers deep, so every value has settled when SETUP_CYCLES have passed
  // and stays stable while the frame runs.

  logic [OFFSET_W-1:0] x_head_r;
  logic [ BYTES_W-1:0] w_bytes_r;
  logic [   COORD_W:0] x_limit_r;
  logic [   COORD_W:0] y_limit_r;
  logic [   COORD_W:0] x_end_r;
  logic [ COORD_W-1:0] last_group_r;
  logic [ COORD_W-1:0] last_row_r;
  logic [ OUT_PPC-1:0] last_pv_r;
  logic                frame_ok_r;
  logic [ COORD_W-1:0] chroma_first_r;
  logic [ COORD_W-1:0] chroma_limit_r;
  logic [ COORD_W-1:0] row_limit_r;
  logic [ COORD_W-1:0] row_first_r;
  logic [   COORD_W:0] y_end_r;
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
    head0_r <= fmt_packed422 ? {chroma_first_r[OFFSET_W-3:0], 2'b00} : x_head_r;
    len0_r <= fmt_packed422 ? BYTES_W'({sample_last_r, 2'b00}) + BYTES_W'(4) : w_bytes_r;
    head_len0_r <= BYTES_W'(head0_r) + len0_r - 1'b1;
    last_word0_r <= COORD_W'(head_len0_r >> OFFSET_W);
    step0_r <= SIZE_W'(OUT_PPC) * SIZE_W'(pixel_bytes);
    window0_r <= SIZE_W'(OUT_PPC) * SIZE_W'(pixel_bytes) + (fmt_packed422 ? SIZE_W'(4) : '0);
  end

  // Walk the setup and the frame
  logic issue;
  logic issue_last;
  logic go;

  assign go = (state_r == ST_SETUP) && (setup_left_r == '0) && frame_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      setup_left_r <= '0;
    end else if (i_start) begin
      state_r      <= ST_SETUP;
      setup_left_r <= SETUP_W'(SETUP_CYCLES - 1);
    end else begin
      case (state_r)
        ST_SETUP: begin
          if (setup_left_r != '0) begin
            setup_left_r <= setup_left_r - 1'b1;
          end else begin
            state_r <= frame_ok_r ? ST_RUN : ST_IDLE;
          end
        end
        ST_RUN: begin
          if (issue && issue_last) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Plane 0 words

  logic                align_avail;
  logic [WINDOW_W-1:0] align_bytes;
  logic                align_first;
  logic                align_last_group;
  logic                align_last_row;

  mdp_unpack_align #(
      .WINDOW_BYTES(WINDOW_BYTES)
  ) u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_start),
      .i_go         (go),
      .i_head       (head0_r),
      .i_last_word  (last_word0_r),
      .i_last_group (last_group_r),
      .i_last_row   (last_row_r),
      .i_step       (step0_r),
      .i_window     (window0_r),
      .i_word_valid (i_word_valid[0]),
      .o_word_ready (o_word_ready[0]),
      .i_word       (i_word[0]),
      .o_avail      (align_avail),
      .i_take       (issue),
      .o_bytes      (align_bytes),
      .o_first_group(align_first),
      .o_last_group (align_last_group),
      .o_last_row   (align_last_row)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // A beat is issued only when the output FIFO will have room for it, so the
  // pipeline behind never stalls and its RAM reads need no hold.

  logic             rows_ready;
  logic             clut_free;
  logic [OCC_W-1:0] occupancy_r;
  logic             fifo_pop;
  tag_t             issue_tag;

  assign issue = (state_r == ST_RUN) && !i_start && align_avail && (occupancy_r != OCC_W'(FIFO_DEPTH))
      && rows_ready && clut_free;
  assign issue_last = align_last_group && align_last_row;
  assign issue_tag = '{
          pv: align_last_group ? last_pv_r : '1,
          sol: align_first,
          eol: align_last_group,
          eof: issue_last
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      occupancy_r <= '0;
    end else if (issue && !fifo_pop) begin
      occupancy_r <= occupancy_r + 1'b1;
    end else if (fifo_pop && !issue) begin
      occupancy_r <= occupancy_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline: S1 holds the window, S2 the decoded pixels, S3 the final pixels

  logic                            s1_valid_r;
  tag_t                            s1_tag_r;
  logic [WINDOW_W-1:0]             s1_bytes_r;
  logic                            s2_valid_r;
  tag_t                            s2_tag_r;
  pix_t [ OUT_PPC-1:0]             s2_pix_r;
  logic                            s3_valid_r;
  tag_t                            s3_tag_r;
  pix_t [ OUT_PPC-1:0]             s3_pix_r;
  pix_t [ OUT_PPC-1:0]             s1_rgb;
  pix_t [ OUT_PPC-1:0]             s2_out;
  pix_t [ OUT_PPC-1:0]             s3_out;
  logic [ OUT_PPC-1:0][COMP_W-1:0] s1_luma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_bytes_r <= align_bytes;
    s1_tag_r   <= issue_tag;
    s2_tag_r   <= s1_tag_r;
    s3_tag_r   <= s2_tag_r;
  end

  // Decode RGB pixels at their byte positions
  mdp_unpack_rgb #(
      .PIXELS(OUT_PPC)
  ) u_rgb (
      .i_fmt        (fmt_r),
      .i_pixel_bytes(pixel_bytes),
      .i_bytes      (s1_bytes_r),
      .o_pix        (s1_rgb)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OUT_PPC; i++) begin
      s2_pix_r[i] <= fmt_yuv ? '{a: OPAQUE, c0: '0, c1: s1_luma[i], c2: '0} : s1_rgb[i];
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pix_r <= s2_out;
  end

  // ---------------------------------------------------------------------------
  // Graphics: CLUT, video: chroma upsampling

  logic [VIDEO_PPC-1:0][COMP_W-1:0] chroma_cb;
  logic [VIDEO_PPC-1:0][COMP_W-1:0] chroma_cr;

  if (IS_VIDEO) begin : g_video
    logic [   SLOTS-1:0][1:0][COMP_W-1:0] pair_chroma;
    logic [ COORD_W-1:0]                  row_max_r;
    logic [ COORD_W-1:0]                  last_row1_r;
    logic [ BYTES_W-1:0]                  len1_r;
    logic [OFFSET_W-1:0]                  head1_r;
    logic [ BYTES_W-1:0]                  head_len1_r;
    logic [ COORD_W-1:0]                  last_word1_r;
    logic [ COORD_W-1:0]                  last_group1_r;
    logic [   COORD_W:0]                  edge_r;
    logic [         2:0]                  edge_slot_r;

    // Place the chroma rows and find the one-past-last chroma slot
    always_ff @(posedge i_clk) begin
      row_max_r <= row_limit_r - row_first_r;
      last_row1_r <= row_last_r - row_first_r;
      len1_r <= fmt_wide ? BYTES_W'({sample_last_r, 2'b00}) + BYTES_W'(4) :
          BYTES_W'({sample_last_r, 1'b0}) + BYTES_W'(2);
      head1_r <= fmt_wide ? {chroma_first_r[OFFSET_W-3:0], 2'b00} : {chroma_first_r[OFFSET_W-2:0], 1'b0};
      head_len1_r <= BYTES_W'(head1_r) + len1_r - 1'b1;
      last_word1_r <= COORD_W'(head_len1_r >> OFFSET_W);
      last_group1_r <= sample_last_r >> 3;
      edge_r <= {1'b0, sample_last_r} + 1'b1 - {last_group_r[COORD_W-3:0], 2'b00};
      edge_slot_r <= (edge_r != '0 && edge_r < (COORD_W + 1)'(SLOTS)) ? edge_r[2:0] : 3'd0;
    end

    // Decode luma of YUV pixels
    always_comb begin
      for (int i = 0; i < OUT_PPC; i++) begin
        int unsigned position;
        position = i + 32'(src_x_r[0]);
        case (fmt_r)
          FMT_UYVY: s1_luma[i] = expand8(s1_bytes_r[8*(4*(position/2)+1+2*(position%2))+:8]);
          FMT_YUY2: s1_luma[i] = expand8(s1_bytes_r[8*(4*(position/2)+2*(position%2))+:8]);
          FMT_P010: s1_luma[i] = expand10(s1_bytes_r[16*i+6+:10]);
          default:  s1_luma[i] = expand8(s1_bytes_r[8*i+:8]);
        endcase
      end
    end

    // Pick the chroma of packed 4:2:2 pairs
    always_comb begin
      for (int j = 0; j < SLOTS; j++) begin
        if (fmt_r == FMT_UYVY) begin
          pair_chroma[j][0] = expand8(s1_bytes_r[8*(4*j)+:8]);
          pair_chroma[j][1] = expand8(s1_bytes_r[8*(4*j+2)+:8]);
        end else begin
          pair_chroma[j][0] = expand8(s1_bytes_r[8*(4*j+1)+:8]);
          pair_chroma[j][1] = expand8(s1_bytes_r[8*(4*j+3)+:8]);
        end
      end
    end

    mdp_csc_upsample u_upsample (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_start      (i_start),
        .i_go         (go && fmt_yuv),
        .i_planar     (fmt_planar),
        .i_wide       (fmt_wide),
        .i_swap       (fmt_swap),
        .i_linear     (linear_r),
        .i_odd_x      (src_x_r[0]),
        .i_odd_y      (src_y_r[0]),
        .i_row_max    (row_max_r),
        .i_head       (head1_r),
        .i_last_word  (last_word1_r),
        .i_last_group (last_group1_r),
        .i_last_row   (last_row1_r),
        .i_edge_slot  (edge_slot_r),
        .i_word_valid (i_word_valid[1]),
        .o_word_ready (o_word_ready[1]),
        .i_word       (i_word[1]),
        .o_rows_ready (rows_ready),
        .i_issue      (issue && fmt_yuv),
        .i_issue_eol  (align_last_group),
        .i_issue_eof  (issue_last),
        .i_pair_chroma(pair_chroma),
        .o_cb         (chroma_cb),
        .o_cr         (chroma_cr)
    );

    assign clut_free = 1'b1;
    assign s2_out = s2_pix_r;

    // CLUT writes are not used by video layers
    logic unused_clut;
    assign unused_clut = ^{i_clut_wr, fmt_index};

  end else begin : g_graphics
    clut_wr_t                           clut_wr_r;
    logic     [OUT_PPC-1:0][CLUT_W-1:0] clut_data;
    logic                               clut_read;

    // Delay each table write by one cycle and hold issue in the cycle it
    // arrives, so the write lands where no beat reads the single-port copies.
    assign clut_free = !(fmt_index && i_clut_wr.we);
    assign clut_read = s1_valid_r && fmt_index;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        clut_wr_r.we <= 1'b0;
      end else begin
        clut_wr_r.we <= i_clut_wr.we;
      end
      clut_wr_r.addr <= i_clut_wr.addr;
      clut_wr_r.data <= i_clut_wr.data;
    end

    // Keep one copy of the table per pixel of a beat
    for (genvar i = 0; i < OUT_PPC; i++) begin : g_clut
      mdp_ram_1p #(
          .WORDS(CLUT_DEPTH),
          .WIDTH(CLUT_W)
      ) u_clut (
          .i_clk  (i_clk),
          .i_en   (clut_wr_r.we || clut_read),
          .i_we   (clut_wr_r.we),
          .i_addr (clut_wr_r.we ? clut_wr_r.addr : s1_bytes_r[8*i+:8]),
          .i_wdata(clut_wr_r.data),
          .o_rdata(clut_data[i])
      );
    end

    // Expand looked-up entries
    always_comb begin
      for (int i = 0; i < OUT_PPC; i++) begin
        if (fmt_index) begin
          s2_out[i] = '{
              a: OPAQUE,
              c0: expand8(clut_data[i][23:16]),
              c1: expand8(clut_data[i][15:8]),
              c2: expand8(clut_data[i][7:0])
          };
        end else begin
          s2_out[i] = s2_pix_r[i];
        end
      end
    end

    assign rows_ready = 1'b1;
    assign s1_luma = '0;
    assign chroma_cb = '0;
    assign chroma_cr = '0;
    assign o_word_ready[1] = 1'b0;

    // The second plane and YUV settings are used by video layers only
    logic unused_video;
    assign unused_video = ^{
      i_word_valid[1],
      i_word[1],
      linear_r,
      fmt_wide,
      fmt_swap,
      fmt_planar,
      row_limit_r,
      row_last_r,
      row_first_r,
      s1_luma
    };

    clut_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(clut_wr_r.we && clut_read));
  end

  // ---------------------------------------------------------------------------
  // Final pixels and output FIFO

  entry_t fifo_in;
  entry_t fifo_out;
  logic fifo_rst_n;
  logic fifo_room;
  logic fifo_valid;
  logic [OCC_W-1:0] fifo_level_unused;

  // Combine luma with upsampled chroma and clear padding
  always_comb begin
    for (int i = 0; i < OUT_PPC; i++) begin
      if (IS_VIDEO && fmt_yuv) begin
        s3_out[i] = '{a: OPAQUE, c0: chroma_cr[i], c1: s3_pix_r[i].c1, c2: chroma_cb[i]};
      end else begin
        s3_out[i] = s3_pix_r[i];
      end
      if (!s3_tag_r.pv[i]) begin
        s3_out[i] = '0;
      end
    end
  end

  assign fifo_in = '{pix: s3_out, tag: s3_tag_r};
  assign fifo_rst_n = i_rst_n && !i_start;

  mdp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(s3_valid_r),
      .o_ready(fifo_room),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(i_ready),
      .o_data (fifo_out),
      .o_level(fifo_level_unused)
  );

  assign fifo_pop = fifo_valid && i_ready;
  assign o_valid  = fifo_valid;

  if (IS_VIDEO) begin : g_video_out
    assign o_vbeat = '{
            pix: fifo_out.pix,
            pv: fifo_out.tag.pv,
            sol: fifo_out.tag.sol,
            eol: fifo_out.tag.eol,
            eof: fifo_out.tag.eof
        };
    assign o_beat = '0;

    // The premultiplied flag travels with graphics beats only
    logic unused_premult;
    assign unused_premult = premult_r;
  end else begin : g_graphics_out
    assign o_beat = '{
            pix: fifo_out.pix,
            pv: fifo_out.tag.pv,
            premult: premult_r,
            sol: fifo_out.tag.sol,
            eol: fifo_out.tag.eol,
            eof: fifo_out.tag.eof
        };
    assign o_vbeat = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions

  unpack_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_valid && !i_ready |=> o_valid && $stable(
      fifo_out
  ));

  unpack_fifo_never_full_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) s3_valid_r |-> fifo_room);

  unpack_occupancy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_W'(FIFO_DEPTH));

  unpack_no_beat_in_start_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_valid && !issue && o_word_ready == 2'b00);

  unpack_no_word_taken_outside_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_RUN && i_word_valid[0] |-> !o_word_ready[0]);

  unpack_settings_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) state_r == ST_RUN |-> $stable(
      {head0_r, last_word0_r, last_group_r, last_row_r, step0_r, window0_r, last_pv_r}
  ));

endmodule
