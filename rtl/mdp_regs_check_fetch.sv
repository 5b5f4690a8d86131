// Fetch budget and line work of a layer

module mdp_regs_check_fetch
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
#(
    parameter int unsigned X_W     = COORD_W + 2,
    parameter int unsigned RSTEP_W = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic        [    CHK_STEP_W-1:0] i_step,
    input  logic                             i_video,
    input  logic                             i_owner_wb,
    input  logic        [      BUDGET_W-1:0] i_line_budget,
    input  logic        [FETCH_BUDGET_W-6:0] i_budget_beats,
    input  logic                             i_field_fetch,
    input  fmt_class_e                       i_fmt_class,
    input  logic        [               2:0] i_bpp,
    input  logic                             i_wide_sample,
    input  logic                             i_used0,
    input  logic                             i_used1,
    input  logic        [       RSTEP_W-1:0] i_rows0,
    input  logic        [       RSTEP_W-1:0] i_rows1,
    input  logic signed [           X_W-1:0] i_crop_last,
    input  logic                             i_vis,
    input  logic signed [           X_W-1:0] i_vis_w,
    input  logic signed [           X_W-1:0] i_src_x,
    input  logic        [           X_W-1:0] i_src_w,
    input  logic                             i_rotated,
    input  logic        [           X_W-1:0] i_pass_pixels,
    input  logic        [       COORD_W-1:0] i_tiles0,
    input  logic        [       COORD_W-1:0] i_tiles1,
    output logic                             o_fail_fetch,
    output logic                             o_fail_work
);

  // Widths of the intermediate values
  localparam int unsigned BYTE_W = X_W + 4;
  localparam int unsigned BEATS_W = BYTE_W - 5 + 1;
  localparam int unsigned SUM_W = BEATS_W + 5;

  // Signed constants, so that no operand turns an expression unsigned
  localparam logic signed [X_W-1:0] X_ONE = X_W'(1);
  localparam logic signed [BYTE_W-1:0] BYTE_ONE = BYTE_W'(1);

  // Row ends and work
  logic [X_W-1:0] work_w;
  logic [RSTEP_W-1:0] fetch_rows0;
  logic [X_W-1:0] xe_r;
  logic [X_W-1:0] cs0_r;
  logic [X_W-1:0] groups_r;
  logic [X_W-1:0] pairs_r;
  logic [X_W-1:0] vis_pairs_r;
  logic signed [X_W-1:0] cs1_r;
  logic [BYTE_W-1:0] src_x3_r;
  logic [BYTE_W-1:0] xe3_r;
  logic [BYTE_W-1:0] work_lo_r;
  logic [BYTE_W-1:0] work_hi_r;
  logic signed [X_W-1:0] cs1_end_r;
  logic [BYTE_W-1:0] work_video_r;
  logic [BYTE_W-1:0] work_r;
  logic signed [BYTE_W-1:0] start0_r;
  logic signed [BYTE_W-1:0] end0_r;
  logic signed [BYTE_W-1:0] start1_r;
  logic signed [BYTE_W-1:0] end1_r;
  logic filled0_r;
  logic filled1_r;
  logic signed [BYTE_W-1:0] first_beat0_r;
  logic signed [BYTE_W-1:0] first_beat1_r;
  logic signed [BYTE_W-1:0] last_beat0_r;
  logic signed [BYTE_W-1:0] last_beat1_r;
  logic [BEATS_W-1:0] span0_r;
  logic [BEATS_W-1:0] span1_r;
  logic [BEATS_W-1:0] beats0_r;
  logic [BEATS_W-1:0] beats1_r;
  logic [SUM_W-1:0] fetch0_lo_r;
  logic [SUM_W-1:0] fetch0_hi_r;
  logic [SUM_W-1:0] fetch1_lo_r;
  logic [SUM_W-1:0] fetch1_hi_r;
  logic [SUM_W-1:0] fetch_sum_r;

  // Verdicts
  logic fail_work_r;
  logic fail_fetch_r;

  // Find the row ends
  // A pass of a rotated layer reads whole tiles, so its line work counts
  // the pixels of the tiles in place of the source width.
  assign work_w = i_rotated ? i_pass_pixels : i_src_w;

  always_ff @(posedge i_clk) begin
    if (i_step == CHK_END) begin
      xe_r <= X_W'(i_src_x) + i_src_w;
      cs0_r <= X_W'(i_src_x) >> 1;
      groups_r <= (i_bpp >= 3'd3) ? (work_w + X_W'(3)) >> 2 : (work_w + X_W'(7)) >> 3;
      pairs_r <= (work_w + X_W'(1)) >> 1;
      vis_pairs_r <= (X_W'(i_vis_w) + X_W'(1)) >> 1;
    end
  end

  // Find the last chroma sample and the video work
  always_ff @(posedge i_clk) begin
    if (i_step == CHK_CHROMA) begin
      cs1_r <= (signed'(xe_r >> 1) < (i_crop_last >>> 1)) ? signed'(xe_r >> 1) : (i_crop_last >>> 1);
      src_x3_r <= BYTE_W'(i_src_x) + (BYTE_W'(i_src_x) << 1);
      xe3_r <= BYTE_W'(xe_r) + (BYTE_W'(xe_r) << 1);
      work_lo_r <= (i_rows0[0] ? BYTE_W'(groups_r) : '0) +
          (i_rows0[1] ? BYTE_W'(groups_r) << 1 : '0);
      work_hi_r <= (i_rows0[2] ? BYTE_W'(groups_r) << 2 : '0) +
          (i_rows0[3] ? BYTE_W'(groups_r) << 3 : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step == CHK_WORK) begin
      cs1_end_r <= cs1_r + X_ONE;
      work_video_r <= work_lo_r + work_hi_r;
    end
  end

  // Find the byte range of each plane
  always_ff @(posedge i_clk) begin
    if (i_step == CHK_RANGE) begin
      case (i_fmt_class)
        CLASS_PACKED: begin
          case (i_bpp)
            3'd4: begin
              start0_r <= BYTE_W'(i_src_x) << 2;
              end0_r   <= BYTE_W'(xe_r) << 2;
            end
            3'd3: begin
              start0_r <= src_x3_r;
              end0_r   <= xe3_r;
            end
            3'd2: begin
              start0_r <= BYTE_W'(i_src_x) << 1;
              end0_r   <= BYTE_W'(xe_r) << 1;
            end
            default: begin
              start0_r <= BYTE_W'(i_src_x);
              end0_r   <= BYTE_W'(xe_r);
            end
          endcase
        end
        CLASS_PAIRS: begin
          start0_r <= BYTE_W'(cs0_r) << 2;
          end0_r   <= BYTE_W'(cs1_end_r) << 2;
        end
        default: begin
          start0_r <= i_wide_sample ? BYTE_W'(i_src_x) << 1 : BYTE_W'(i_src_x);
          end0_r   <= i_wide_sample ? BYTE_W'(xe_r) << 1 : BYTE_W'(xe_r);
        end
      endcase
      start1_r <= BYTE_W'(cs0_r) << (i_wide_sample ? 2 : 1);
      end1_r   <= BYTE_W'(cs1_end_r) << (i_wide_sample ? 2 : 1);
      if (i_video) begin
        work_r <= (work_video_r > BYTE_W'(vis_pairs_r)) ? work_video_r : BYTE_W'(vis_pairs_r);
      end else begin
        work_r <= BYTE_W'(pairs_r);
      end
    end
  end

  // Count the beats of each plane's row
  always_ff @(posedge i_clk) begin
    if (i_step == CHK_BEAT0) begin
      filled0_r <= end0_r > start0_r;
      filled1_r <= end1_r > start1_r;
      first_beat0_r <= start0_r >>> 5;
      first_beat1_r <= start1_r >>> 5;
      last_beat0_r <= (end0_r - BYTE_ONE) >>> 5;
      last_beat1_r <= (end1_r - BYTE_ONE) >>> 5;
      fail_work_r <= !i_owner_wb && i_vis && i_used0 && (work_r > BYTE_W'(i_line_budget));
    end
    if (i_step == CHK_BEAT1) begin
      span0_r <= BEATS_W'(last_beat0_r - first_beat0_r);
      span1_r <= BEATS_W'(last_beat1_r - first_beat1_r);
    end
    if (i_step == CHK_BEAT2) begin
      if (i_rotated) begin
        beats0_r <= BEATS_W'(i_tiles0) << (i_field_fetch ? 2 : 1);
        beats1_r <= i_field_fetch ? '0 : BEATS_W'(i_tiles1) << 1;
      end else begin
        beats0_r <= (filled0_r && i_used0) ? span0_r + 1'b1 : '0;
        beats1_r <= (filled1_r && i_used1) ? span1_r + 1'b1 : '0;
      end
    end
  end

  // Multiply the beats by the rows per output line
  // A rotated strip with FIELD_FETCH serves one line of a field alone.
  assign fetch_rows0 = (i_rotated && i_field_fetch) ? RSTEP_W'(1) : i_rows0;

  always_ff @(posedge i_clk) begin
    if (i_step == CHK_FETCH0) begin
      fetch0_lo_r <= (fetch_rows0[0] ? SUM_W'(beats0_r) : '0) +
          (fetch_rows0[1] ? SUM_W'(beats0_r) << 1 : '0);
      fetch0_hi_r <= (fetch_rows0[2] ? SUM_W'(beats0_r) << 2 : '0) +
          (fetch_rows0[3] ? SUM_W'(beats0_r) << 3 : '0);
      fetch1_lo_r <= (i_rows1[0] ? SUM_W'(beats1_r) : '0) +
          (i_rows1[1] ? SUM_W'(beats1_r) << 1 : '0);
      fetch1_hi_r <= (i_rows1[2] ? SUM_W'(beats1_r) << 2 : '0) +
          (i_rows1[3] ? SUM_W'(beats1_r) << 3 : '0);
    end
    if (i_step == CHK_FETCH1) begin
      fetch0_lo_r <= fetch0_lo_r + fetch0_hi_r;
      fetch1_lo_r <= fetch1_lo_r + fetch1_hi_r;
    end
    if (i_step == CHK_FETCH2) begin
      fetch_sum_r <= fetch0_lo_r + fetch1_lo_r;
    end
    if (i_step == CHK_BUDGET) begin
      fail_fetch_r <= i_vis && (fetch_sum_r > SUM_W'(i_budget_beats));
    end
  end

  assign o_fail_fetch = fail_fetch_r;
  assign o_fail_work  = fail_work_r;

  check_fetch_unused_plane_fetches_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_step == CHK_FETCH0) && !i_used1 |-> (beats1_r == '0));

endmodule
