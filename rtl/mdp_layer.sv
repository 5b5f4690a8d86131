// Layer pipeline

module mdp_layer
  import mdp_pkg::*;
#(
    parameter int unsigned LAYER_INDEX = LAYER_G0,
    parameter bit          IS_VIDEO    = 1'b0,
    parameter int unsigned FIFO_WORDS  = 8
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  layer_cfg_t                                        i_cfg,
    input  logic                                              i_start,
    input  logic                                              i_field,
    input  logic                                              i_hit,
    input  logic                                              i_pb_valid,
    input  logic       [PBUF_GRANT_WORDS-1:0]                 i_pb_wvalid,
    input  logic       [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] i_pb_data,
    output logic                                              o_pb_room,
    input  clut_wr_t                                          i_clut_wr,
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
      .i_push_valid (i_pb_valid),
      .i_push_wvalid(i_pb_wvalid),
      .i_push_data  (i_pb_data),
      .o_room       (o_pb_room),
      .o_valid      (word_valid),
      .i_ready      (word_ready),
      .o_word       (word)
  );

  // Turn words into window pixels
  if (!IS_VIDEO) begin : g_graphics
    logic   chroma_ready_unused;
    vbeat_t vbeat_unused;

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
  end else begin : g_video
    // The video input side (eight pixels a clock, chroma upsampling, scaler
    // and matrix) is not part of this build.
    $error("mdp_layer: the video pipeline is not available");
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
