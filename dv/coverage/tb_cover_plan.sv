// Cover points of the test plan

module tb_cover_plan
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input out_cfg_t   [NUM_OUTPUTS-1:0]            i_out_cfg,
    input layer_cfg_t [ NUM_LAYERS-1:0]            i_layer_cfg,
    input wb_cfg_t                                 i_wb_cfg,
    input logic       [NUM_OUTPUTS-1:0]            i_frame_start,
    input logic       [ NUM_LAYERS-1:0]            i_layer_start,
    input logic       [ NUM_LAYERS-1:0]            i_layer_field,
    input logic                                    i_wb_start,
    input logic                                    i_go_write,
    input logic       [ NUM_OWNERS-1:0]            i_go_bits,
    input logic       [NUM_OUTPUTS-1:0]            i_commit_evt,
    input logic       [NUM_OUTPUTS-1:0]            i_port_running,
    input logic       [ NUM_OWNERS-1:0]            i_reject,
    input logic       [ NUM_OWNERS-1:0][RULE_W-1:0] i_cause,
    input logic                                    i_rvalid,
    input logic                                    i_rready,
    input logic                                    i_rlast,
    input logic       [            1:0]            i_rresp
);

  // The points of a generate loop would be merged into one, so every point
  // below is written out on its own line with its own label.
`define TB_COVER(name, expr) \
  name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));

  localparam logic [STEP_W-1:0] STEP_UNITY = STEP_W'(1 << STEP_FRAC_W);

  logic [NUM_LAYERS-1:0] shown;
  logic [NUM_LAYERS-1:0] started;
  logic [NUM_LAYERS-1:0] right_edge;
  logic [NUM_LAYERS-1:0] bottom_edge;
  logic [NUM_LAYERS-1:0][4:0] layer_fmt;
  logic gfx_start;
  logic video_start;
  logic wb_frame;
  logic output_reject;
  logic [RULE_W-1:0] output_cause;
  logic [RULE_W-1:0] wb_cause;
  logic [NUM_LAYERS-1:0] rotated;
  logic [NUM_LAYERS-1:0][1:0] walk_used;
  logic [NUM_LAYERS-1:0] last_strip_one_pass;

  // Layers starting a frame on an output
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      owner_e owner;
      port_cfg_t port;
      logic signed [COORD_W+1:0] right;
      logic signed [COORD_W+1:0] bottom;
      owner = i_layer_cfg[l].owner;
      port = i_out_cfg[owner[0]].port;
      right = (COORD_W + 2)'(i_layer_cfg[l].win_x) + (COORD_W + 2)'({2'b0, i_layer_cfg[l].win_w});
      bottom = (COORD_W + 2)'(i_layer_cfg[l].win_y) + (COORD_W + 2)'({2'b0, i_layer_cfg[l].win_h});
      shown[l] = i_layer_cfg[l].vis && (owner == OWNER_OUT0 || owner == OWNER_OUT1);
      started[l] = i_layer_start[l] && shown[l];
      right_edge[l] = right == (COORD_W + 2)'({2'b0, port.hact});
      bottom_edge[l] = bottom == (COORD_W + 2)'({2'b0, port.vact});
      layer_fmt[l] = i_layer_cfg[l].fmt;
    end
  end

  // Rotated layers starting a frame on an output
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      rotated[l] = started[l] && (i_layer_cfg[l].rotation == ROT_90 || i_layer_cfg[l].rotation == ROT_270);
      for (int p = 0; p < 2; p++) begin
        walk_used[l][p] = rotated[l] && (i_layer_cfg[l].walk[p].tiles != '0);
      end
      last_strip_one_pass[l] = i_layer_cfg[l].walk[0].line_first ^ i_layer_cfg[l].walk[0].lines[0];
    end
  end

  // Owners, frames and causes
  assign gfx_start = started[LAYER_G0] || started[LAYER_G1];
  assign video_start = started[LAYER_V0] || started[LAYER_V1];
  assign wb_frame = i_wb_start && i_wb_cfg.enable;
  assign output_reject = i_reject[0] || i_reject[1];
  assign output_cause = (i_reject[0] ? i_cause[0] : '0) | (i_reject[1] ? i_cause[1] : '0);
  assign wb_cause = i_reject[OWNER_WB_INDEX] ? i_cause[OWNER_WB_INDEX] : '0;

  // Corner cases
  `TB_COVER(nv12_odd_x_odd_w, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_NV12 && i_layer_cfg[LAYER_V0].crop_x[0] && i_layer_cfg[LAYER_V0].crop_w[0]) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_NV12 && i_layer_cfg[LAYER_V1].crop_x[0] && i_layer_cfg[LAYER_V1].crop_w[0]))
  `TB_COVER(nv12_odd_y_odd_h, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_NV12 && i_layer_cfg[LAYER_V0].crop_y[0] && i_layer_cfg[LAYER_V0].crop_h[0]) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_NV12 && i_layer_cfg[LAYER_V1].crop_y[0] && i_layer_cfg[LAYER_V1].crop_h[0]))
  `TB_COVER(go_on_commit_line, i_go_write && |(i_go_bits[NUM_OUTPUTS-1:0] & i_commit_evt & i_port_running))
  `TB_COVER(error_on_last_beat, i_rvalid && i_rready && i_rlast && i_rresp[1])
  `TB_COVER(interlaced_odd_total, |(i_frame_start & {i_out_cfg[1].port.interlaced && (i_out_cfg[1].port.vtotal0[0] ^ i_out_cfg[1].port.vtotal1[0]), i_out_cfg[0].port.interlaced && (i_out_cfg[0].port.vtotal0[0] ^ i_out_cfg[0].port.vtotal1[0])}))
  `TB_COVER(scaled_at_right_edge, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && right_edge[LAYER_V0]) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && right_edge[LAYER_V1]))
  `TB_COVER(scaled_at_bottom_edge, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && bottom_edge[LAYER_V0]) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && bottom_edge[LAYER_V1]))

  // Graphics layer formats
  `TB_COVER(gfx_argb8888, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_ARGB8888) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_ARGB8888))
  `TB_COVER(gfx_abgr8888, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_ABGR8888) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_ABGR8888))
  `TB_COVER(gfx_rgba8888, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_RGBA8888) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_RGBA8888))
  `TB_COVER(gfx_bgra8888, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_BGRA8888) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_BGRA8888))
  `TB_COVER(gfx_rgb888, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_RGB888) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_RGB888))
  `TB_COVER(gfx_rgb565, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_RGB565) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_RGB565))
  `TB_COVER(gfx_argb1555, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_ARGB1555) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_ARGB1555))
  `TB_COVER(gfx_argb4444, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_ARGB4444) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_ARGB4444))
  `TB_COVER(gfx_argb2101010, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_ARGB2101010) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_ARGB2101010))
  `TB_COVER(gfx_index8, (started[LAYER_G0] && layer_fmt[LAYER_G0] == FMT_INDEX8) || (started[LAYER_G1] && layer_fmt[LAYER_G1] == FMT_INDEX8))

  // Video layer formats
  `TB_COVER(video_argb8888, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_ARGB8888) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_ARGB8888))
  `TB_COVER(video_abgr8888, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_ABGR8888) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_ABGR8888))
  `TB_COVER(video_rgba8888, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_RGBA8888) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_RGBA8888))
  `TB_COVER(video_bgra8888, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_BGRA8888) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_BGRA8888))
  `TB_COVER(video_rgb888, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_RGB888) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_RGB888))
  `TB_COVER(video_rgb565, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_RGB565) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_RGB565))
  `TB_COVER(video_argb1555, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_ARGB1555) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_ARGB1555))
  `TB_COVER(video_argb4444, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_ARGB4444) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_ARGB4444))
  `TB_COVER(video_argb2101010, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_ARGB2101010) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_ARGB2101010))
  `TB_COVER(video_uyvy, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_UYVY) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_UYVY))
  `TB_COVER(video_yuy2, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_YUY2) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_YUY2))
  `TB_COVER(video_nv12, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_NV12) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_NV12))
  `TB_COVER(video_nv21, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_NV21) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_NV21))
  `TB_COVER(video_p010, (started[LAYER_V0] && layer_fmt[LAYER_V0] == FMT_P010) || (started[LAYER_V1] && layer_fmt[LAYER_V1] == FMT_P010))

  // Video layer scaling
  `TB_COVER(scale_h_up, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && i_layer_cfg[LAYER_V0].hstep < STEP_UNITY) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && i_layer_cfg[LAYER_V1].hstep < STEP_UNITY))
  `TB_COVER(scale_h_down, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && i_layer_cfg[LAYER_V0].hstep > STEP_UNITY) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && i_layer_cfg[LAYER_V1].hstep > STEP_UNITY))
  `TB_COVER(scale_v_up, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && i_layer_cfg[LAYER_V0].vstep < STEP_UNITY) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && i_layer_cfg[LAYER_V1].vstep < STEP_UNITY))
  `TB_COVER(scale_v_down, (started[LAYER_V0] && i_layer_cfg[LAYER_V0].scale_en && i_layer_cfg[LAYER_V0].vstep > STEP_UNITY) || (started[LAYER_V1] && i_layer_cfg[LAYER_V1].scale_en && i_layer_cfg[LAYER_V1].vstep > STEP_UNITY))

  // Alpha modes
  `TB_COVER(alpha_global, (started[0] && i_layer_cfg[0].alpha_mode == ALPHA_GLOBAL) || (started[1] && i_layer_cfg[1].alpha_mode == ALPHA_GLOBAL) || (started[2] && i_layer_cfg[2].alpha_mode == ALPHA_GLOBAL) || (started[3] && i_layer_cfg[3].alpha_mode == ALPHA_GLOBAL))
  `TB_COVER(alpha_pixel, (started[0] && i_layer_cfg[0].alpha_mode == ALPHA_PIXEL) || (started[1] && i_layer_cfg[1].alpha_mode == ALPHA_PIXEL) || (started[2] && i_layer_cfg[2].alpha_mode == ALPHA_PIXEL) || (started[3] && i_layer_cfg[3].alpha_mode == ALPHA_PIXEL))
  `TB_COVER(alpha_combined, (started[0] && i_layer_cfg[0].alpha_mode == ALPHA_COMBINED) || (started[1] && i_layer_cfg[1].alpha_mode == ALPHA_COMBINED) || (started[2] && i_layer_cfg[2].alpha_mode == ALPHA_COMBINED) || (started[3] && i_layer_cfg[3].alpha_mode == ALPHA_COMBINED))
  `TB_COVER(alpha_straight, (started[0] && !i_layer_cfg[0].premult) || (started[1] && !i_layer_cfg[1].premult) || (started[2] && !i_layer_cfg[2].premult) || (started[3] && !i_layer_cfg[3].premult))
  `TB_COVER(alpha_premult, (started[0] && i_layer_cfg[0].premult) || (started[1] && i_layer_cfg[1].premult) || (started[2] && i_layer_cfg[2].premult) || (started[3] && i_layer_cfg[3].premult))

  // Write-back formats and scaling
  `TB_COVER(wb_argb8888, wb_frame && i_wb_cfg.fmt == FMT_ARGB8888)
  `TB_COVER(wb_rgb565, wb_frame && i_wb_cfg.fmt == FMT_RGB565)
  `TB_COVER(wb_uyvy, wb_frame && i_wb_cfg.fmt == FMT_UYVY)
  `TB_COVER(wb_yuy2, wb_frame && i_wb_cfg.fmt == FMT_YUY2)
  `TB_COVER(wb_nv12, wb_frame && i_wb_cfg.fmt == FMT_NV12)
  `TB_COVER(wb_nv21, wb_frame && i_wb_cfg.fmt == FMT_NV21)
  `TB_COVER(wb_p010, wb_frame && i_wb_cfg.fmt == FMT_P010)
  `TB_COVER(wb_scale_down, wb_frame && i_wb_cfg.scale_en && (i_wb_cfg.hstep > STEP_UNITY || i_wb_cfg.vstep > STEP_UNITY))
  `TB_COVER(wb_scale_up, wb_frame && i_wb_cfg.scale_en && (i_wb_cfg.hstep < STEP_UNITY || i_wb_cfg.vstep < STEP_UNITY))

  // Output reject rules
  `TB_COVER(reject_timing, output_reject && output_cause[RULE_TIMING])
  `TB_COVER(reject_commit_line, output_reject && output_cause[RULE_COMMIT_LINE])
  `TB_COVER(reject_format, output_reject && output_cause[RULE_FORMAT])
  `TB_COVER(reject_scale, output_reject && output_cause[RULE_SCALE])
  `TB_COVER(reject_pitch, output_reject && output_cause[RULE_PITCH])
  `TB_COVER(reject_align, output_reject && output_cause[RULE_ALIGN])
  `TB_COVER(reject_fetch, output_reject && output_cause[RULE_FETCH])
  `TB_COVER(reject_work, output_reject && output_cause[RULE_WORK])
  `TB_COVER(reject_window, output_reject && output_cause[RULE_WINDOW])
  `TB_COVER(reject_ownership, output_reject && output_cause[RULE_OWNERSHIP])
  `TB_COVER(reject_rings, output_reject && output_cause[RULE_RINGS])
  `TB_COVER(reject_thresh, output_reject && output_cause[RULE_THRESH])

  // Write-back reject rules (source, format, scale, pitch, alignment)
  `TB_COVER(wb_reject_source, i_reject[OWNER_WB_INDEX] && wb_cause[0])
  `TB_COVER(wb_reject_format, i_reject[OWNER_WB_INDEX] && wb_cause[2])
  `TB_COVER(wb_reject_scale, i_reject[OWNER_WB_INDEX] && wb_cause[3])
  `TB_COVER(wb_reject_pitch, i_reject[OWNER_WB_INDEX] && wb_cause[4])
  `TB_COVER(wb_reject_align, i_reject[OWNER_WB_INDEX] && wb_cause[5])

  // Rotation
  `TB_COVER(rot_90, (rotated[0] && i_layer_cfg[0].rotation == ROT_90) || (rotated[1] && i_layer_cfg[1].rotation == ROT_90) || (rotated[2] && i_layer_cfg[2].rotation == ROT_90) || (rotated[3] && i_layer_cfg[3].rotation == ROT_90))
  `TB_COVER(rot_270, (rotated[0] && i_layer_cfg[0].rotation == ROT_270) || (rotated[1] && i_layer_cfg[1].rotation == ROT_270) || (rotated[2] && i_layer_cfg[2].rotation == ROT_270) || (rotated[3] && i_layer_cfg[3].rotation == ROT_270))
  `TB_COVER(rot_argb8888, (rotated[0] && layer_fmt[0] == FMT_ARGB8888) || (rotated[1] && layer_fmt[1] == FMT_ARGB8888) || (rotated[2] && layer_fmt[2] == FMT_ARGB8888) || (rotated[3] && layer_fmt[3] == FMT_ARGB8888))
  `TB_COVER(rot_abgr8888, (rotated[0] && layer_fmt[0] == FMT_ABGR8888) || (rotated[1] && layer_fmt[1] == FMT_ABGR8888) || (rotated[2] && layer_fmt[2] == FMT_ABGR8888) || (rotated[3] && layer_fmt[3] == FMT_ABGR8888))
  `TB_COVER(rot_rgba8888, (rotated[0] && layer_fmt[0] == FMT_RGBA8888) || (rotated[1] && layer_fmt[1] == FMT_RGBA8888) || (rotated[2] && layer_fmt[2] == FMT_RGBA8888) || (rotated[3] && layer_fmt[3] == FMT_RGBA8888))
  `TB_COVER(rot_bgra8888, (rotated[0] && layer_fmt[0] == FMT_BGRA8888) || (rotated[1] && layer_fmt[1] == FMT_BGRA8888) || (rotated[2] && layer_fmt[2] == FMT_BGRA8888) || (rotated[3] && layer_fmt[3] == FMT_BGRA8888))
  `TB_COVER(rot_rgb565, (rotated[0] && layer_fmt[0] == FMT_RGB565) || (rotated[1] && layer_fmt[1] == FMT_RGB565) || (rotated[2] && layer_fmt[2] == FMT_RGB565) || (rotated[3] && layer_fmt[3] == FMT_RGB565))
  `TB_COVER(rot_argb1555, (rotated[0] && layer_fmt[0] == FMT_ARGB1555) || (rotated[1] && layer_fmt[1] == FMT_ARGB1555) || (rotated[2] && layer_fmt[2] == FMT_ARGB1555) || (rotated[3] && layer_fmt[3] == FMT_ARGB1555))
  `TB_COVER(rot_argb4444, (rotated[0] && layer_fmt[0] == FMT_ARGB4444) || (rotated[1] && layer_fmt[1] == FMT_ARGB4444) || (rotated[2] && layer_fmt[2] == FMT_ARGB4444) || (rotated[3] && layer_fmt[3] == FMT_ARGB4444))
  `TB_COVER(rot_argb2101010, (rotated[0] && layer_fmt[0] == FMT_ARGB2101010) || (rotated[1] && layer_fmt[1] == FMT_ARGB2101010) || (rotated[2] && layer_fmt[2] == FMT_ARGB2101010) || (rotated[3] && layer_fmt[3] == FMT_ARGB2101010))
  `TB_COVER(rot_index8, (rotated[0] && layer_fmt[0] == FMT_INDEX8) || (rotated[1] && layer_fmt[1] == FMT_INDEX8) || (rotated[2] && layer_fmt[2] == FMT_INDEX8) || (rotated[3] && layer_fmt[3] == FMT_INDEX8))
  `TB_COVER(rot_nv12, (rotated[0] && layer_fmt[0] == FMT_NV12) || (rotated[1] && layer_fmt[1] == FMT_NV12) || (rotated[2] && layer_fmt[2] == FMT_NV12) || (rotated[3] && layer_fmt[3] == FMT_NV12))
  `TB_COVER(rot_nv21, (rotated[0] && layer_fmt[0] == FMT_NV21) || (rotated[1] && layer_fmt[1] == FMT_NV21) || (rotated[2] && layer_fmt[2] == FMT_NV21) || (rotated[3] && layer_fmt[3] == FMT_NV21))
  `TB_COVER(rot_p010, (rotated[0] && layer_fmt[0] == FMT_P010) || (rotated[1] && layer_fmt[1] == FMT_P010) || (rotated[2] && layer_fmt[2] == FMT_P010) || (rotated[3] && layer_fmt[3] == FMT_P010))
  `TB_COVER(rot_one_pass_first, (rotated[0] && i_layer_cfg[0].walk[0].line_first) || (rotated[1] && i_layer_cfg[1].walk[0].line_first) || (rotated[2] && i_layer_cfg[2].walk[0].line_first) || (rotated[3] && i_layer_cfg[3].walk[0].line_first))
  `TB_COVER(rot_one_pass_last, (rotated[0] && last_strip_one_pass[0]) || (rotated[1] && last_strip_one_pass[1]) || (rotated[2] && last_strip_one_pass[2]) || (rotated[3] && last_strip_one_pass[3]))
  `TB_COVER(rot_skip_first, (rotated[0] && i_layer_cfg[0].field_fetch && i_layer_cfg[0].walk[0].line_first && i_layer_field[0]) || (rotated[1] && i_layer_cfg[1].field_fetch && i_layer_cfg[1].walk[0].line_first && i_layer_field[1]) || (rotated[2] && i_layer_cfg[2].field_fetch && i_layer_cfg[2].walk[0].line_first && i_layer_field[2]) || (rotated[3] && i_layer_cfg[3].field_fetch && i_layer_cfg[3].walk[0].line_first && i_layer_field[3]))
  `TB_COVER(rot_skip_last, (rotated[0] && i_layer_cfg[0].field_fetch && last_strip_one_pass[0] && !i_layer_field[0]) || (rotated[1] && i_layer_cfg[1].field_fetch && last_strip_one_pass[1] && !i_layer_field[1]) || (rotated[2] && i_layer_cfg[2].field_fetch && last_strip_one_pass[2] && !i_layer_field[2]) || (rotated[3] && i_layer_cfg[3].field_fetch && last_strip_one_pass[3] && !i_layer_field[3]))
  `TB_COVER(rot_head_trim, (walk_used[0][0] && i_layer_cfg[0].walk[0].head != '0) || (walk_used[0][1] && i_layer_cfg[0].walk[1].head != '0) || (walk_used[1][0] && i_layer_cfg[1].walk[0].head != '0) || (walk_used[1][1] && i_layer_cfg[1].walk[1].head != '0) || (walk_used[2][0] && i_layer_cfg[2].walk[0].head != '0) || (walk_used[2][1] && i_layer_cfg[2].walk[1].head != '0) || (walk_used[3][0] && i_layer_cfg[3].walk[0].head != '0) || (walk_used[3][1] && i_layer_cfg[3].walk[1].head != '0))
  `TB_COVER(rot_head_word, (walk_used[0][0] && i_layer_cfg[0].walk[0].head[TILE_OFFSET_W-1]) || (walk_used[0][1] && i_layer_cfg[0].walk[1].head[TILE_OFFSET_W-1]) || (walk_used[1][0] && i_layer_cfg[1].walk[0].head[TILE_OFFSET_W-1]) || (walk_used[1][1] && i_layer_cfg[1].walk[1].head[TILE_OFFSET_W-1]) || (walk_used[2][0] && i_layer_cfg[2].walk[0].head[TILE_OFFSET_W-1]) || (walk_used[2][1] && i_layer_cfg[2].walk[1].head[TILE_OFFSET_W-1]) || (walk_used[3][0] && i_layer_cfg[3].walk[0].head[TILE_OFFSET_W-1]) || (walk_used[3][1] && i_layer_cfg[3].walk[1].head[TILE_OFFSET_W-1]))
  `TB_COVER(rot_tail_trim, (walk_used[0][0] && i_layer_cfg[0].walk[0].tail != '0) || (walk_used[0][1] && i_layer_cfg[0].walk[1].tail != '0) || (walk_used[1][0] && i_layer_cfg[1].walk[0].tail != '0) || (walk_used[1][1] && i_layer_cfg[1].walk[1].tail != '0) || (walk_used[2][0] && i_layer_cfg[2].walk[0].tail != '0) || (walk_used[2][1] && i_layer_cfg[2].walk[1].tail != '0) || (walk_used[3][0] && i_layer_cfg[3].walk[0].tail != '0) || (walk_used[3][1] && i_layer_cfg[3].walk[1].tail != '0))
  `TB_COVER(rot_tail_word, (walk_used[0][0] && i_layer_cfg[0].walk[0].tail[TILE_OFFSET_W-1]) || (walk_used[0][1] && i_layer_cfg[0].walk[1].tail[TILE_OFFSET_W-1]) || (walk_used[1][0] && i_layer_cfg[1].walk[0].tail[TILE_OFFSET_W-1]) || (walk_used[1][1] && i_layer_cfg[1].walk[1].tail[TILE_OFFSET_W-1]) || (walk_used[2][0] && i_layer_cfg[2].walk[0].tail[TILE_OFFSET_W-1]) || (walk_used[2][1] && i_layer_cfg[2].walk[1].tail[TILE_OFFSET_W-1]) || (walk_used[3][0] && i_layer_cfg[3].walk[0].tail[TILE_OFFSET_W-1]) || (walk_used[3][1] && i_layer_cfg[3].walk[1].tail[TILE_OFFSET_W-1]))
  `TB_COVER(reject_rotation, output_reject && output_cause[RULE_ROTATION])
  `TB_COVER(reject_strips, output_reject && output_cause[RULE_STRIPS])

`undef TB_COVER

endmodule

bind mdp_top tb_cover_plan u_cover_plan (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_out_cfg     (out_cfg),
    .i_layer_cfg   (layer_cfg),
    .i_wb_cfg      (wb_cfg),
    .i_frame_start (frame_start),
    .i_layer_start (layer_start),
    .i_layer_field (layer_field),
    .i_wb_start    (wb_start),
    .i_go_write    (u_regs.u_commit.i_go_write),
    .i_go_bits     (u_regs.u_commit.i_go_bits),
    .i_commit_evt  (commit_evt),
    .i_port_running(port_running),
    .i_reject      (u_regs.u_commit.o_reject),
    .i_cause       (u_regs.u_commit.i_cause),
    .i_rvalid      (i_rvalid),
    .i_rready      (o_rready),
    .i_rlast       (i_rlast),
    .i_rresp       (i_rresp)
);
