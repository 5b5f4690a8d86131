// Write-back

module mdp_wb
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  wb_cfg_t                      i_cfg,
    input  out_cfg_t   [NUM_OUTPUTS-1:0] i_out_cfg,
    input  layer_cfg_t [ NUM_LAYERS-1:0] i_layer_cfg,
    input  scoef_wr_t                    i_scoef_wr,
    input  logic                         i_copy_busy,
    input  logic       [NUM_OUTPUTS-1:0] i_frame_start,
    input  logic       [NUM_OUTPUTS-1:0] i_frame_field,
    input  logic                         i_start,
    input  logic       [NUM_OUTPUTS-1:0] i_blend_valid,
    input  logic       [NUM_OUTPUTS-1:0] i_blend_ready,
    input  beat_t      [NUM_OUTPUTS-1:0] i_blend_beat,
    input  logic       [ NUM_LAYERS-1:0] i_layer_valid,
    output logic       [ NUM_LAYERS-1:0] o_layer_ready,
    input  beat_t      [ NUM_LAYERS-1:0] i_layer_beat,
    input  logic       [  AXI_QOS_W-1:0] i_qos_write,
    output logic       [   AXI_ID_W-1:0] o_awid,
    output logic       [ AXI_ADDR_W-1:0] o_awaddr,
    output logic       [  AXI_LEN_W-1:0] o_awlen,
    output logic       [            2:0] o_awsize,
    output logic       [            1:0] o_awburst,
    output logic                         o_awlock,
    output logic       [            3:0] o_awcache,
    output logic       [            2:0] o_awprot,
    output logic       [  AXI_QOS_W-1:0] o_awqos,
    output logic                         o_awvalid,
    input  logic                         i_awready,
    output logic       [ AXI_DATA_W-1:0] o_wdata,
    output logic       [ AXI_STRB_W-1:0] o_wstrb,
    output logic                         o_wlast,
    output logic                         o_wvalid,
    input  logic                         i_wready,
    input  logic       [   AXI_ID_W-1:0] i_bid,
    input  logic       [            1:0] i_bresp,
    input  logic                         i_bvalid,
    output logic                         o_bready,
    output logic                         o_busy,
    output logic                         o_done,
    output logic                         o_overflow,
    output logic                         o_error,
    output logic                         o_skip
);

  // Source beats buffered while the scaler sets up a frame or field
  localparam int unsigned SOURCE_DEPTH = 24;

  // Frame settings
  // The enable and size fields of the latched bank act in the frame control
  /* verilator lint_off UNUSEDSIGNAL */
  wb_cfg_t                           cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              copy;
  logic                              interlaced;
  logic        [        COORD_W-1:0] src_w;
  logic        [        COORD_W-1:0] src_h;
  logic        [        COORD_W-1:0] width;
  logic        [        COORD_W-1:0] height;
  logic signed [        PHASE_W-1:0] vphase1;
  logic                              clear;
  logic                              capture;
  logic                              drop;
  logic                              alloc_en;
  logic                              issue_en;
  logic                              flush;

  // Source
  logic                              src_valid;
  logic                              src_ready;
  beat_t                             src_beat;
  logic                              src_eof;
  logic                              overflow;

  // Direct path
  logic                              crop_in_valid;
  logic                              crop_in_ready;
  logic                              crop_valid;
  logic                              crop_ready;
  beat_t                             crop_beat;

  // Scaled path
  logic                              widen_in_valid;
  logic                              widen_in_ready;
  logic                              widen_valid;
  logic                              widen_ready;
  vbeat_t                            widen_beat;
  logic                              scale_valid;
  logic                              scale_ready;
  beat_t                             scale_beat;
  logic                              scale_start;
  logic                              fed_now;
  logic                              scaled_now;
  logic                              fed_r;
  logic                              scaled_r;
  logic                              discard;
  logic                              restart_r;
  logic                              second_r;
  logic signed [        PHASE_W-1:0] vphase;

  // Matrix, downsampling and packing
  logic                              csc_in_valid;
  logic                              csc_in_ready;
  beat_t                             csc_in_beat;
  logic                              csc_valid;
  logic                              csc_ready;
  beat_t                             csc_beat;
  logic                              down_valid;
  logic                              down_ready;
  wb_pair_t                          down_pair;

  // Write FIFO and AXI
  logic                              room;
  logic        [     WB_FIFO_AW-1:0] alloc_slot;
  logic                              alloc;
  logic                              alloc_plane;
  wb_burst_t                         alloc_burst;
  logic                              write;
  logic                              write_plane;
  logic        [     WB_FIFO_AW-1:0] write_slot;
  wb_word_t                          write_word;
  logic                              pack_done;
  logic                              burst_valid;
  logic                              burst_ready;
  wb_burst_t                         burst;
  logic                              release_burst;
  logic        [WB_BEAT_INDEX_W-1:0] release_len;
  logic                              word_valid;
  logic                              word_ready;
  wb_word_t                          word;
  logic                              words_owed;
  logic                              fifo_empty;
  logic                              bus_error;
  logic                              axi_idle;

  // Frame control
  mdp_wb_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_out_cfg    (i_out_cfg),
      .i_layer_cfg  (i_layer_cfg),
      .i_scoef_wr   (i_scoef_wr),
      .i_copy_busy  (i_copy_busy),
      .i_frame_start(i_frame_start),
      .i_frame_field(i_frame_field),
      .i_start      (i_start),
      .i_src_eof    (src_eof),
      .i_overflow   (overflow),
      .i_bus_error  (bus_error),
      .i_pack_done  (pack_done),
      .i_fifo_empty (fifo_empty),
      .i_axi_idle   (axi_idle),
      .i_words_owed (words_owed),
      .o_cfg        (cfg),
      .o_copy       (copy),
      .o_interlaced (interlaced),
      .o_src_w      (src_w),
      .o_src_h      (src_h),
      .o_w          (width),
      .o_h          (height),
      .o_vphase1    (vphase1),
      .o_clear      (clear),
      .o_capture    (capture),
      .o_drop       (drop),
      .o_alloc_en   (alloc_en),
      .o_issue_en   (issue_en),
      .o_flush      (flush),
      .o_busy       (o_busy),
      .o_done       (o_done),
      .o_overflow   (o_overflow),
      .o_error      (o_error),
      .o_skip       (o_skip)
  );

  // Source and input buffer
  mdp_wb_source #(
      .DEPTH(SOURCE_DEPTH)
  ) u_source (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_capture    (capture),
      .i_drop       (drop),
      .i_src        (cfg.src),
      .i_blend_valid(i_blend_valid),
      .i_blend_ready(i_blend_ready),
      .i_blend_beat (i_blend_beat),
      .i_layer_valid(i_layer_valid),
      .i_layer_beat (i_layer_beat),
      .o_layer_ready(o_layer_ready),
      .o_valid      (src_valid),
      .i_ready      (src_ready),
      .o_beat       (src_beat),
      .o_eof        (src_eof),
      .o_overflow   (overflow)
  );

  // Steer to the scaler or around it
  // The scaler can deliver its last row before it has read every source
  // row, so the rest of a field is dropped once the field's output is out.
  assign discard = scaled_r && !fed_r;
  assign widen_in_valid = src_valid && cfg.scale_en && !discard;
  assign crop_in_valid = src_valid && !cfg.scale_en;
  assign src_ready = cfg.scale_en ? (discard || widen_in_ready) : crop_in_ready;

  mdp_wb_crop u_crop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_w    (width),
      .i_h    (height),
      .i_valid(crop_in_valid),
      .o_ready(crop_in_ready),
      .i_beat (src_beat),
      .o_valid(crop_valid),
      .i_ready(crop_ready),
      .o_beat (crop_beat)
  );

  // Feed the scaler one field at a time
  // Field 1 waits until field 0 has been both read and delivered, then the
  // scaler restarts with field 1's vertical start.
  assign fed_now = cfg.scale_en && src_valid && src_ready && src_beat.eof;
  assign scaled_now = scale_valid && scale_ready && scale_beat.eof;
  assign scale_start = clear || restart_r;
  assign vphase = restart_r ? vphase1 : cfg.vphase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || restart_r) begin
      fed_r    <= 1'b0;
      scaled_r <= 1'b0;
    end else begin
      fed_r    <= fed_r || fed_now;
      scaled_r <= scaled_r || scaled_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      restart_r <= 1'b0;
      second_r  <= 1'b0;
    end else begin
      restart_r <= interlaced && !second_r && !restart_r && (fed_r || fed_now) &&
          (scaled_r || scaled_now);
      second_r <= second_r || restart_r;
    end
  end

  mdp_wb_widen u_widen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear || restart_r),
      .i_hold (fed_r),
      .i_valid(widen_in_valid),
      .o_ready(widen_in_ready),
      .i_beat (src_beat),
      .o_valid(widen_valid),
      .i_ready(widen_ready),
      .o_beat (widen_beat)
  );

  mdp_scale #(
      .COPIES(2)
  ) u_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (scale_start),
      .i_copy   (copy),
      .i_src_w  (src_w),
      .i_src_h  (src_h),
      .i_out_w  (width),
      .i_out_h  (height),
      .i_hphase (cfg.hphase),
      .i_vphase (vphase),
      .i_hstep  (cfg.hstep),
      .i_vstep  (cfg.vstep),
      .i_coef_wr(i_scoef_wr),
      .i_valid  (widen_valid),
      .o_ready  (widen_ready),
      .i_beat   (widen_beat),
      .o_valid  (scale_valid),
      .i_ready  (scale_ready),
      .o_beat   (scale_beat)
  );

  // Join the two paths
  assign csc_in_valid = cfg.scale_en ? scale_valid : crop_valid;
  assign csc_in_beat  = cfg.scale_en ? scale_beat : crop_beat;
  assign scale_ready  = cfg.scale_en && csc_in_ready;
  assign crop_ready   = !cfg.scale_en && csc_in_ready;

  mdp_csc u_csc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (clear),
      .i_enable   (cfg.csc_en),
      .i_range_en (1'b0),
      .i_csc      (cfg.csc),
      .i_range_map('0),
      .i_valid    (csc_in_valid),
      .o_ready    (csc_in_ready),
      .i_beat     (csc_in_beat),
      .o_valid    (csc_valid),
      .i_ready    (csc_ready),
      .o_beat     (csc_beat)
  );

  // Downsample and pack
  mdp_wb_down u_down (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (clear),
      .i_chroma(wb_chroma(cfg.fmt)),
      .i_h     (height),
      .i_valid (csc_valid),
      .o_ready (csc_ready),
      .i_beat  (csc_beat),
      .o_valid (down_valid),
      .i_ready (down_ready),
      .o_pair  (down_pair)
  );

  mdp_wb_pack u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_fmt        (cfg.fmt),
      .i_w          (width),
      .i_interlaced (interlaced),
      .i_base0      (cfg.base0),
      .i_base1      (cfg.base1),
      .i_pitch0     (cfg.pitch0),
      .i_pitch1     (cfg.pitch1),
      .i_valid      (down_valid),
      .o_ready      (down_ready),
      .i_pair       (down_pair),
      .i_alloc_en   (alloc_en),
      .i_room       (room),
      .i_alloc_slot (alloc_slot),
      .o_alloc      (alloc),
      .o_alloc_plane(alloc_plane),
      .o_alloc_burst(alloc_burst),
      .o_write      (write),
      .o_write_plane(write_plane),
      .o_write_slot (write_slot),
      .o_write_word (write_word),
      .o_done       (pack_done)
  );

  // Write FIFO
  mdp_wb_fifo u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_alloc      (alloc),
      .i_alloc_plane(alloc_plane),
      .i_alloc_burst(alloc_burst),
      .o_alloc_slot (alloc_slot),
      .o_room       (room),
      .i_write      (write),
      .i_write_plane(write_plane),
      .i_write_slot (write_slot),
      .i_write_word (write_word),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_ready),
      .o_burst      (burst),
      .i_release    (release_burst),
      .i_release_len(release_len),
      .o_word_valid (word_valid),
      .i_word_ready (word_ready),
      .o_word       (word),
      .o_words_owed (words_owed),
      .o_empty      (fifo_empty)
  );

  // AXI write master
  mdp_wb_axi u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_en   (issue_en),
      .i_idle_cycles(cfg.idle_cycles),
      .i_qos        (i_qos_write),
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst      (burst),
      .o_release    (release_burst),
      .o_release_len(release_len),
      .i_word_valid (word_valid),
      .o_word_ready (word_ready),
      .i_word       (word),
      .o_awid       (o_awid),
      .o_awaddr     (o_awaddr),
      .o_awlen      (o_awlen),
      .o_awsize     (o_awsize),
      .o_awburst    (o_awburst),
      .o_awlock     (o_awlock),
      .o_awcache    (o_awcache),
      .o_awprot     (o_awprot),
      .o_awqos      (o_awqos),
      .o_awvalid    (o_awvalid),
      .i_awready    (i_awready),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .i_bvalid     (i_bvalid),
      .o_bready     (o_bready),
      .o_error      (bus_error),
      .o_idle       (axi_idle)
  );

  // A blender is never stalled and a layer beat always lands
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_layer_ready != '0 |-> capture);

endmodule
