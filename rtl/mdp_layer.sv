// Layer pipeline

module mdp_layer
  import mdp_pkg::*;
#(
    parameter  int unsigned LAYER_INDEX = LAYER_G0,
    parameter  bit          IS_VIDEO    = 1'b0,
    parameter  int unsigned FIFO_WORDS  = 8,
    localparam int unsigned PLANES      = IS_VIDEO ? 2 : 1
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  layer_cfg_t                                        i_cfg,
    input  logic                                              i_start,
    input  logic                                              i_field,
    input  logic                                              i_hit,
    input  logic       [          PLANES-1:0]                 i_pb_valid,
    input  logic       [PBUF_GRANT_WORDS-1:0]                 i_pb_wvalid,
    input  logic       [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] i_pb_data,
    output logic       [          PLANES-1:0]                 o_pb_room,
    input  clut_wr_t                                          i_clut_wr,
    input  scoef_wr_t                                         i_scoef_wr,
    output logic                                              o_valid,
    input  logic                                              i_ready,
    output beat_t                                             o_beat
);

  logic                   word_valid;
  logic                   word_ready;
  logic  [AXI_DATA_W-1:0] word;
  logic                   show;
  logic                   window_valid;
  logic                   window_ready;
  beat_t                  window_beat;

  if (IS_VIDEO != (LAYER_INDEX >= LAYER_V0)) begin : g_bad_index
    $error("mdp_layer: LAYER_INDEX %0d does not match IS_VIDEO %0d", LAYER_INDEX, IS_VIDEO);
  end

  // Buffer the pushed words
  mdp_layer_fifo #(
      .WORDS(FIFO_WORDS)
  ) u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_start),
      .i_push_valid (i_pb_valid[0]),
      .i_push_wvalid(i_pb_wvalid),
      .i_push_data  (i_pb_data),
      .o_room       (o_pb_room[0]),
      .o_valid      (word_valid),
      .i_ready      (word_ready),
      .o_word       (word)
  );

  // Turn words into window pixels
  if (!IS_VIDEO) begin : g_graphics
    logic   chroma_ready_unused;
    vbeat_t vbeat_unused;
    logic   scoef_unused;

    mdp_unpack #(
        .OUT_PPC(PPC)
    ) u_unpack (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (i_cfg),
        .i_start     (i_start),
        .i_field     (i_field),
        .i_word_valid({1'b0, word_valid}),
        .o_word_ready({chroma_ready_unused, word_ready}),
        .i_word      ({{AXI_DATA_W{1'b0}}, word}),
        .i_clut_wr   (i_clut_wr),
        .o_valid     (window_valid),
        .i_ready     (window_ready),
        .o_beat      (window_beat),
        .o_vbeat     (vbeat_unused)
    );

    assign scoef_unused = ^i_scoef_wr;
  end else begin : g_video
    logic                         chroma_valid;
    logic                         chroma_ready;
    logic        [AXI_DATA_W-1:0] chroma;
    logic                         vbeat_valid;
    logic                         vbeat_ready;
    vbeat_t                       vbeat;
    beat_t                        beat_unused;
    logic                         scale_en_r;
    logic                         premult_r;
    logic                         gear_valid;
    logic                         gear_ready;
    beat_t                        gear_beat;
    logic                         scale_valid;
    logic                         scale_ready;
    beat_t                        scale_beat;
    logic signed [   PHASE_W-1:0] vphase;
    logic                         pair_valid;
    logic                         pair_ready;
    beat_t                        pair_beat;
    logic                         yuv;

    // Buffer the chroma plane
    mdp_layer_fifo #(
        .WORDS(FIFO_WORDS)
    ) u_chroma_fifo (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_start),
        .i_push_valid (i_pb_valid[1]),
        .i_push_wvalid(i_pb_wvalid),
        .i_push_data  (i_pb_data),
        .o_room       (o_pb_room[1]),
        .o_valid      (chroma_valid),
        .i_ready      (chroma_ready),
        .o_word       (chroma)
    );

    // Unpack and upsample eight pixels a beat
    mdp_unpack #(
        .OUT_PPC(VIDEO_PPC)
    ) u_unpack (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (i_cfg),
        .i_start     (i_start),
        .i_field     (i_field),
        .i_word_valid({chroma_valid, word_valid}),
        .o_word_ready({chroma_ready, word_ready}),
        .i_word      ({chroma, word}),
        .i_clut_wr   (i_clut_wr),
        .o_valid     (vbeat_valid),
        .i_ready     (vbeat_ready),
        .o_beat      (beat_unused),
        .o_vbeat     (vbeat)
    );

    // Choose the scaler or the gearbox for the frame
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scale_en_r <= 1'b0;
      end else if (i_start) begin
        scale_en_r <= i_cfg.scale_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_start) begin
        premult_r <= i_cfg.premult;
      end
    end

    assign vbeat_ready = scale_en_r ? scale_ready : gear_ready;

    // Split into pixel pairs
    mdp_layer_gearbox u_gearbox (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(i_start),
        .i_valid(vbeat_valid && !scale_en_r),
        .o_ready(gear_ready),
        .i_beat (vbeat),
        .o_valid(gear_valid),
        .i_ready(pair_ready && !scale_en_r),
        .o_beat (gear_beat)
    );

    // Scale to the visible window
    // Field 1 of an interlaced output starts half a vertical step lower.
    assign vphase = i_cfg.src_vphase + (i_field ? PHASE_W'(i_cfg.vstep >> 1) : '0);

    mdp_scale u_scale (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (i_start),
        .i_copy   (1'b0),
        .i_src_w  (i_cfg.src_w),
        .i_src_h  (i_cfg.src_h),
        .i_out_w  (i_cfg.vis_x1 - i_cfg.vis_x0),
        .i_out_h  (i_cfg.vis_y1 - i_cfg.vis_y0),
        .i_hphase (i_cfg.src_hphase),
        .i_vphase (vphase),
        .i_hstep  (i_cfg.hstep),
        .i_vstep  (i_cfg.vstep),
        .i_coef_wr(i_scoef_wr),
        .i_valid  (vbeat_valid && scale_en_r),
        .o_ready  (scale_ready),
        .i_beat   (vbeat),
        .o_valid  (scale_valid),
        .i_ready  (pair_ready && scale_en_r),
        .o_beat   (scale_beat)
    );

    // Merge the two paths and mark premultiplied pixels
    always_comb begin
      pair_valid = scale_en_r ? scale_valid : gear_valid;
      pair_beat = scale_en_r ? scale_beat : gear_beat;
      pair_beat.premult = premult_r;
    end

    // Map the range and convert the color
    assign yuv = (i_cfg.fmt >= FMT_UYVY) && (i_cfg.fmt <= FMT_P010);

    mdp_csc u_csc (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (i_start),
        .i_enable   (i_cfg.csc_en),
        .i_range_en (yuv),
        .i_csc      (i_cfg.csc),
        .i_range_map(i_cfg.range_map),
        .i_valid    (pair_valid),
        .o_ready    (pair_ready),
        .i_beat     (pair_beat),
        .o_valid    (window_valid),
        .i_ready    (window_ready),
        .o_beat     (window_beat)
    );

    video_unused_path_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
        !(scale_en_r ? gear_valid : scale_valid));
  end

  // Align to the screen and fill after a hit
  assign show = i_cfg.vis && (i_cfg.owner != OWNER_NONE);

  mdp_layer_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_show      (show),
      .i_vis_x0    (i_cfg.vis_x0),
      .i_vis_x1    (i_cfg.vis_x1),
      .i_vis_y0    (i_cfg.vis_y0),
      .i_vis_y1    (i_cfg.vis_y1),
      .i_fill_color(i_cfg.fill_color),
      .i_hit       (i_hit),
      .i_valid     (window_valid),
      .o_ready     (window_ready),
      .i_beat      (window_beat),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_beat      (o_beat)
  );

endmodule
