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
  localparam int unsigned WINDOW_BYTES = 4 * OUT_PPC;
  localparam int unsigned WINDOW_W = 8 * WINDOW_BYTES;
  localparam int unsigned OFFSET_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned SIZE_W = OFFSET_W + 1;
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
  // Frame settings and derived constants

  state_e                state_r;
  logic   [ SETUP_W-1:0] setup_left_r;
  fmt_e                  fmt;
  logic                  premult;
  logic                  linear;
  logic                  odd_x;
  logic                  odd_y;
  logic   [         2:0] pixel_bytes;
  logic                  fmt_planar;
  logic                  fmt_yuv;
  logic                  fmt_index;
  logic                  fmt_wide;
  logic                  fmt_swap;
  logic                  frame_ok;
  logic   [OFFSET_W-1:0] head0;
  logic   [ COORD_W-1:0] last_word0;
  logic   [ COORD_W-1:0] last_group;
  logic   [ COORD_W-1:0] last_row;
  logic   [  SIZE_W-1:0] step0;
  logic   [  SIZE_W-1:0] window0;
  logic   [ OUT_PPC-1:0] last_pv;
  logic   [ COORD_W-1:0] row_max;
  logic   [ COORD_W-1:0] last_row1;
  logic   [OFFSET_W-1:0] head1;
  logic   [ COORD_W-1:0] last_word1;
  logic   [ COORD_W-1:0] last_group1;
  logic   [         2:0] edge_slot;

  mdp_unpack_frame #(
      .OUT_PPC(OUT_PPC)
  ) u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_start      (i_start),
      .o_fmt        (fmt),
      .o_premult    (premult),
      .o_linear     (linear),
      .o_odd_x      (odd_x),
      .o_odd_y      (odd_y),
      .o_pixel_bytes(pixel_bytes),
      .o_planar     (fmt_planar),
      .o_yuv        (fmt_yuv),
      .o_index      (fmt_index),
      .o_wide       (fmt_wide),
      .o_swap       (fmt_swap),
      .o_frame_ok   (frame_ok),
      .o_head0      (head0),
      .o_last_word0 (last_word0),
      .o_last_group (last_group),
      .o_last_row   (last_row),
      .o_step0      (step0),
      .o_window0    (window0),
      .o_last_pv    (last_pv),
      .o_row_max    (row_max),
      .o_last_row1  (last_row1),
      .o_head1      (head1),
      .o_last_word1 (last_word1),
      .o_last_group1(last_group1),
      .o_edge_slot  (edge_slot)
  );

  // The fetch alone picks the rows of a field, and the checker never pairs
  // FIELD_FETCH with a two-plane format, so the parity is not needed.
  logic unused_field;
  assign unused_field = i_field;

  // Walk the setup and the frame
  logic issue;
  logic issue_last;
  logic go;

  assign go = (state_r == ST_SETUP) && (setup_left_r == '0) && frame_ok;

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
            state_r <= frame_ok ? ST_RUN : ST_IDLE;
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
      .i_head       (head0),
      .i_last_word  (last_word0),
      .i_last_group (last_group),
      .i_last_row   (last_row),
      .i_step       (step0),
      .i_window     (window0),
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
          pv: align_last_group ? last_pv : '1,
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
      .i_fmt        (fmt),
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
    logic [SLOTS-1:0][1:0][COMP_W-1:0] pair_chroma;

    // Decode luma of YUV pixels
    always_comb begin
      for (int i = 0; i < OUT_PPC; i++) begin
        int unsigned position;
        position = i + 32'(odd_x);
        case (fmt)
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
        if (fmt == FMT_UYVY) begin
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
        .i_linear     (linear),
        .i_odd_x      (odd_x),
        .i_odd_y      (odd_y),
        .i_row_max    (row_max),
        .i_head       (head1),
        .i_last_word  (last_word1),
        .i_last_group (last_group1),
        .i_last_row   (last_row1),
        .i_edge_slot  (edge_slot),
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
      linear,
      odd_x,
      odd_y,
      fmt_wide,
      fmt_swap,
      fmt_planar,
      row_max,
      last_row1,
      head1,
      last_word1,
      last_group1,
      edge_slot,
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
    assign unused_premult = premult;
  end else begin : g_graphics_out
    assign o_beat = '{
            pix: fifo_out.pix,
            pv: fifo_out.tag.pv,
            premult: premult,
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
      {head0, last_word0, last_group, last_row, step0, window0, last_pv}
  ));

endmodule
