// Murree-DPU top level

module mdp_top
  import mdp_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // APB4 slave
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic      [ APB_ADDR_W-1:0]          i_paddr,
    input  logic      [ APB_DATA_W-1:0]          i_pwdata,
    input  logic      [ APB_STRB_W-1:0]          i_pstrb,
    input  logic      [            2:0]          i_pprot,
    output logic      [ APB_DATA_W-1:0]          o_prdata,
    output logic                                 o_pready,
    output logic                                 o_pslverr,
    // AXI4 read address
    output logic      [   AXI_ID_W-1:0]          o_arid,
    output logic      [ AXI_ADDR_W-1:0]          o_araddr,
    output logic      [  AXI_LEN_W-1:0]          o_arlen,
    output logic      [            2:0]          o_arsize,
    output logic      [            1:0]          o_arburst,
    output logic                                 o_arlock,
    output logic      [            3:0]          o_arcache,
    output logic      [            2:0]          o_arprot,
    output logic      [  AXI_QOS_W-1:0]          o_arqos,
    output logic                                 o_arvalid,
    input  logic                                 i_arready,
    // AXI4 read data
    input  logic      [   AXI_ID_W-1:0]          i_rid,
    input  logic      [ AXI_DATA_W-1:0]          i_rdata,
    input  logic      [            1:0]          i_rresp,
    input  logic                                 i_rlast,
    input  logic                                 i_rvalid,
    output logic                                 o_rready,
    // AXI4 write address
    output logic      [   AXI_ID_W-1:0]          o_awid,
    output logic      [ AXI_ADDR_W-1:0]          o_awaddr,
    output logic      [  AXI_LEN_W-1:0]          o_awlen,
    output logic      [            2:0]          o_awsize,
    output logic      [            1:0]          o_awburst,
    output logic                                 o_awlock,
    output logic      [            3:0]          o_awcache,
    output logic      [            2:0]          o_awprot,
    output logic      [  AXI_QOS_W-1:0]          o_awqos,
    output logic                                 o_awvalid,
    input  logic                                 i_awready,
    // AXI4 write data
    output logic      [ AXI_DATA_W-1:0]          o_wdata,
    output logic      [ AXI_STRB_W-1:0]          o_wstrb,
    output logic                                 o_wlast,
    output logic                                 o_wvalid,
    input  logic                                 i_wready,
    // AXI4 write response
    input  logic      [   AXI_ID_W-1:0]          i_bid,
    input  logic      [            1:0]          i_bresp,
    input  logic                                 i_bvalid,
    output logic                                 o_bready,
    // Video ports
    input  logic      [NUM_OUTPUTS-1:0]          i_vp_clk,
    input  logic      [NUM_OUTPUTS-1:0]          i_vp_rst_n,
    output logic      [NUM_OUTPUTS-1:0]          o_vp_hsync,
    output logic      [NUM_OUTPUTS-1:0]          o_vp_vsync,
    output logic      [NUM_OUTPUTS-1:0]          o_vp_de,
    output logic      [NUM_OUTPUTS-1:0]          o_vp_field,
    output port_pix_t [NUM_OUTPUTS-1:0][PPC-1:0] o_vp_data,
    // Status
    output logic                                 o_urgent,
    output logic                                 o_irq
);

  localparam int unsigned NUM_GFX = 2;

  // Active configuration and frame control
  out_cfg_t   [     NUM_OUTPUTS-1:0]                 out_cfg;
  layer_cfg_t [      NUM_LAYERS-1:0]                 layer_cfg;
  wb_cfg_t                                           wb_cfg;
  logic       [     NUM_OUTPUTS-1:0]                 commit_evt;
  logic       [     NUM_OUTPUTS-1:0]                 field_evt;
  logic       [     NUM_OUTPUTS-1:0]                 port_running;
  logic       [     NUM_OUTPUTS-1:0]                 frame_start;
  logic       [     NUM_OUTPUTS-1:0]                 frame_field;
  logic       [     NUM_OUTPUTS-1:0]                 port_cfg_send;
  logic       [      NUM_LAYERS-1:0]                 layer_start;
  logic       [      NUM_LAYERS-1:0]                 layer_field;
  clut_wr_t   [         NUM_GFX-1:0]                 clut_wr;
  scoef_wr_t  [     NUM_SCALERS-1:0]                 scoef_wr;
  gamma_wr_t  [     NUM_OUTPUTS-1:0]                 gamma_wr;
  logic       [       AXI_QOS_W-1:0]                 qos_normal;
  logic       [       AXI_QOS_W-1:0]                 qos_urgent;
  logic       [       AXI_QOS_W-1:0]                 qos_write;
  logic                                              wb_start;
  logic                                              wb_copy_busy;

  // Events and counters
  logic       [     NUM_OUTPUTS-1:0]                 underflow_valid;
  logic       [     NUM_OUTPUTS-1:0][          15:0] underflow_pixels;
  logic       [      NUM_LAYERS-1:0]                 bus_error;
  logic       [      NUM_LAYERS-1:0]                 layer_hit;
  logic       [      NUM_PLANES-1:0]                 starved;
  logic       [      NUM_LAYERS-1:0]                 layer_starved;
  logic       [     NUM_OUTPUTS-1:0]                 crc_valid;
  logic       [     NUM_OUTPUTS-1:0][     CRC_W-1:0] crc_result;
  logic       [     NUM_OUTPUTS-1:0]                 crc_mismatch;
  logic       [     NUM_OUTPUTS-1:0]                 frozen;

  // Buffer to layer push ports
  logic       [      NUM_PLANES-1:0]                 pb_valid;
  logic       [PBUF_GRANT_WORDS-1:0]                 pb_wvalid;
  logic       [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] pb_data;
  logic       [      NUM_PLANES-1:0]                 pb_room;

  // Layer streams
  logic       [      NUM_LAYERS-1:0]                 layer_valid;
  logic       [      NUM_LAYERS-1:0]                 layer_ready;
  beat_t      [      NUM_LAYERS-1:0]                 layer_beat;
  logic       [     NUM_OUTPUTS-1:0][NUM_LAYERS-1:0] blend_layer_ready;

  // Output streams
  logic       [     NUM_OUTPUTS-1:0]                 blend_valid;
  logic       [     NUM_OUTPUTS-1:0]                 blend_ready;
  beat_t      [     NUM_OUTPUTS-1:0]                 blend_beat;
  logic       [     NUM_OUTPUTS-1:0]                 post_valid;
  logic       [     NUM_OUTPUTS-1:0]                 post_ready;
  port_beat_t [     NUM_OUTPUTS-1:0]                 post_beat;

  // Port-side taps for the monitor
  port_cfg_t  [     NUM_OUTPUTS-1:0]                 tap_port_cfg;
  logic       [     NUM_OUTPUTS-1:0]                 tap_frame_pulse;
  logic       [     NUM_OUTPUTS-1:0]                 tap_active;
  logic       [     NUM_OUTPUTS-1:0][   COORD_W-1:0] tap_line;
  logic       [     NUM_OUTPUTS-1:0][   COORD_W-1:0] tap_pair;

  // Write-back
  logic       [      NUM_LAYERS-1:0]                 wb_layer_ready;
  logic                                              wb_busy;
  logic                                              wb_done;
  logic                                              wb_overflow;
  logic                                              wb_error;
  logic                                              wb_skip;

  // Register file and commit engine
  mdp_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_out_cfg         (out_cfg),
      .o_layer_cfg       (layer_cfg),
      .o_wb_cfg          (wb_cfg),
      .i_commit_evt      (commit_evt),
      .i_field_evt       (field_evt),
      .i_port_running    (port_running),
      .o_frame_start     (frame_start),
      .o_frame_field     (frame_field),
      .o_port_cfg_send   (port_cfg_send),
      .o_layer_start     (layer_start),
      .o_layer_field     (layer_field),
      .o_clut_wr         (clut_wr),
      .o_scoef_wr        (scoef_wr),
      .o_gamma_wr        (gamma_wr),
      .i_underflow_valid (underflow_valid),
      .i_underflow_pixels(underflow_pixels),
      .i_bus_error       (bus_error),
      .i_starved         (layer_starved),
      .i_wb_busy         (wb_busy),
      .i_wb_done         (wb_done),
      .i_wb_overflow     (wb_overflow),
      .i_wb_error        (wb_error),
      .i_wb_skip         (wb_skip),
      .i_crc_valid       (crc_valid),
      .i_crc_result      (crc_result),
      .i_crc_mismatch    (crc_mismatch),
      .i_frozen          (frozen),
      .o_qos_normal      (qos_normal),
      .o_qos_urgent      (qos_urgent),
      .o_qos_write       (qos_write),
      .o_wb_start        (wb_start),
      .o_wb_copy_busy    (wb_copy_busy),
      .o_irq             (o_irq)
  );

  // Fetch and pixel buffer
  localparam int unsigned PLANE_W = $clog2(NUM_PLANES);
  localparam int unsigned FREE_W = $clog2(PBUF_WORDS + 1);

  logic [NUM_PLANES-1:0]             plane_request;
  logic [NUM_PLANES-1:0]             plane_urgent;
  logic [NUM_PLANES-1:0][FREE_W-1:0] plane_free;
  logic [NUM_PLANES-1:0]             plane_active;
  logic                              stage_ready;
  logic                              issue_valid;
  logic [   PLANE_W-1:0]             issue_plane;
  logic [           2:0]             issue_beats;
  logic                              beat_valid;
  logic [   PLANE_W-1:0]             beat_plane;
  logic [AXI_DATA_W-1:0]             beat_data;
  logic                              beat_publish;
  logic [           2:0]             beat_burst;

  mdp_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer_cfg    (layer_cfg),
      .i_layer_start  (layer_start),
      .i_layer_field  (layer_field),
      .i_frame_start  (frame_start),
      .i_wb_start     (wb_start),
      .i_qos_normal   (qos_normal),
      .i_qos_urgent   (qos_urgent),
      .o_arid         (o_arid),
      .o_araddr       (o_araddr),
      .o_arlen        (o_arlen),
      .o_arsize       (o_arsize),
      .o_arburst      (o_arburst),
      .o_arlock       (o_arlock),
      .o_arcache      (o_arcache),
      .o_arprot       (o_arprot),
      .o_arqos        (o_arqos),
      .o_arvalid      (o_arvalid),
      .i_arready      (i_arready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (i_rlast),
      .i_rvalid       (i_rvalid),
      .o_rready       (o_rready),
      .o_layer_hit    (layer_hit),
      .o_bus_error    (bus_error),
      .i_plane_request(plane_request),
      .i_plane_urgent (plane_urgent),
      .i_plane_free   (plane_free),
      .o_plane_active (plane_active),
      .i_stage_ready  (stage_ready),
      .o_issue_valid  (issue_valid),
      .o_issue_plane  (issue_plane),
      .o_issue_beats  (issue_beats),
      .o_beat_valid   (beat_valid),
      .o_beat_plane   (beat_plane),
      .o_beat_data    (beat_data),
      .o_beat_publish (beat_publish),
      .o_beat_burst   (beat_burst)
  );

  mdp_pbuf u_pbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer_cfg    (layer_cfg),
      .i_layer_start  (layer_start),
      .i_layer_hit    (layer_hit),
      .i_layer_field  (layer_field),
      .i_plane_active (plane_active),
      .o_plane_request(plane_request),
      .o_plane_urgent (plane_urgent),
      .o_plane_free   (plane_free),
      .o_stage_ready  (stage_ready),
      .i_issue_valid  (issue_valid),
      .i_issue_plane  (issue_plane),
      .i_issue_beats  (issue_beats),
      .i_beat_valid   (beat_valid),
      .i_beat_plane   (beat_plane),
      .i_beat_data    (beat_data),
      .i_beat_publish (beat_publish),
      .i_beat_burst   (beat_burst),
      .o_pb_valid     (pb_valid),
      .o_pb_wvalid    (pb_wvalid),
      .o_pb_data      (pb_data),
      .i_pb_room      (pb_room),
      .o_starved      (starved),
      .o_urgent       (o_urgent)
  );

  // Starvation of each layer after its prefill
  mdp_mon_starve u_starve (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_layer_cfg  (layer_cfg),
      .i_layer_start(layer_start),
      .i_layer_hit  (layer_hit),
      .i_pb_valid   (pb_valid),
      .i_pb_wvalid  (pb_wvalid),
      .i_starved    (starved),
      .o_starved    (layer_starved)
  );

  // Graphics layers
  for (genvar g = 0; g < NUM_GFX; g++) begin : g_gfx
    mdp_layer #(
        .LAYER_INDEX(g),
        .IS_VIDEO   (1'b0)
    ) u_layer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (layer_cfg[g]),
        .i_start    (layer_start[g]),
        .i_field    (layer_field[g]),
        .i_hit      (layer_hit[g]),
        .i_pb_valid (pb_valid[g]),
        .i_pb_wvalid(pb_wvalid),
        .i_pb_data  (pb_data),
        .o_pb_room  (pb_room[g]),
        .i_clut_wr  (clut_wr[g]),
        .i_scoef_wr ('0),
        .o_valid    (layer_valid[g]),
        .i_ready    (layer_ready[g]),
        .o_beat     (layer_beat[g])
    );
  end

  // Video layers, each with a luma and a chroma plane
  for (genvar v = NUM_GFX; v < NUM_LAYERS; v++) begin : g_video
    localparam int unsigned LUMA = PLANE_V0_LUMA + 2 * (v - LAYER_V0);

    mdp_layer #(
        .LAYER_INDEX(v),
        .IS_VIDEO   (1'b1)
    ) u_layer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (layer_cfg[v]),
        .i_start    (layer_start[v]),
        .i_field    (layer_field[v]),
        .i_hit      (layer_hit[v]),
        .i_pb_valid (pb_valid[LUMA+:2]),
        .i_pb_wvalid(pb_wvalid),
        .i_pb_data  (pb_data),
        .o_pb_room  (pb_room[LUMA+:2]),
        .i_clut_wr  ('0),
        .i_scoef_wr (scoef_wr[v-LAYER_V0]),
        .o_valid    (layer_valid[v]),
        .i_ready    (layer_ready[v]),
        .o_beat     (layer_beat[v])
    );
  end

  // Route each layer's ready from the blender or write-back that owns it
  always_comb begin
    layer_ready = wb_layer_ready;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      layer_ready = layer_ready | blend_layer_ready[k];
    end
  end

  // Output pipelines
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_out
    mdp_blend #(
        .OUTPUT_INDEX(k)
    ) u_blend (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_out_cfg    (out_cfg[k]),
        .i_layer_cfg  (layer_cfg),
        .i_frame_start(frame_start[k]),
        .i_layer_valid(layer_valid),
        .o_layer_ready(blend_layer_ready[k]),
        .i_layer_beat (layer_beat),
        .o_valid      (blend_valid[k]),
        .i_ready      (blend_ready[k]),
        .o_beat       (blend_beat[k])
    );

    mdp_post #(
        .OUTPUT_INDEX(k)
    ) u_post (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_out_cfg    (out_cfg[k]),
        .i_frame_start(frame_start[k]),
        .i_gamma_wr   (gamma_wr[k]),
        .i_valid      (blend_valid[k]),
        .o_ready      (blend_ready[k]),
        .i_beat       (blend_beat[k]),
        .o_valid      (post_valid[k]),
        .i_ready      (post_ready[k]),
        .o_beat       (post_beat[k])
    );

    mdp_vp u_vp (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_out_cfg         (out_cfg[k]),
        .i_port_cfg_send   (port_cfg_send[k]),
        .i_frame_start     (frame_start[k]),
        .i_frame_field     (frame_field[k]),
        .i_valid           (post_valid[k]),
        .o_ready           (post_ready[k]),
        .i_beat            (post_beat[k]),
        .o_commit_evt      (commit_evt[k]),
        .o_field_evt       (field_evt[k]),
        .o_port_running    (port_running[k]),
        .o_underflow_valid (underflow_valid[k]),
        .o_underflow_pixels(underflow_pixels[k]),
        .i_vp_clk          (i_vp_clk[k]),
        .i_vp_rst_n        (i_vp_rst_n[k]),
        .o_hsync           (o_vp_hsync[k]),
        .o_vsync           (o_vp_vsync[k]),
        .o_de              (o_vp_de[k]),
        .o_field           (o_vp_field[k]),
        .o_data            (o_vp_data[k]),
        .o_port_cfg        (tap_port_cfg[k]),
        .o_frame_pulse     (tap_frame_pulse[k]),
        .o_active          (tap_active[k]),
        .o_line            (tap_line[k]),
        .o_pair            (tap_pair[k])
    );
  end

  // Output monitors
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_mon
    mdp_mon u_mon (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_crc_valid   (crc_valid[k]),
        .o_crc_result  (crc_result[k]),
        .o_crc_mismatch(crc_mismatch[k]),
        .o_frozen      (frozen[k]),
        .i_vp_clk      (i_vp_clk[k]),
        .i_vp_rst_n    (i_vp_rst_n[k]),
        .i_port_cfg    (tap_port_cfg[k]),
        .i_frame_pulse (tap_frame_pulse[k]),
        .i_active      (tap_active[k]),
        .i_line        (tap_line[k]),
        .i_pair        (tap_pair[k]),
        .i_field       (o_vp_field[k]),
        .i_data        (o_vp_data[k])
    );
  end

  // Write-back
  mdp_wb u_wb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (wb_cfg),
      .i_out_cfg    (out_cfg),
      .i_layer_cfg  (layer_cfg),
      .i_scoef_wr   (scoef_wr[NUM_SCALERS-1]),
      .i_copy_busy  (wb_copy_busy),
      .i_frame_start(frame_start),
      .i_frame_field(frame_field),
      .i_start      (wb_start),
      .i_blend_valid(blend_valid),
      .i_blend_ready(blend_ready),
      .i_blend_beat (blend_beat),
      .i_layer_valid(layer_valid),
      .o_layer_ready(wb_layer_ready),
      .i_layer_beat (layer_beat),
      .i_qos_write  (qos_write),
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
      .o_busy       (wb_busy),
      .o_done       (wb_done),
      .o_overflow   (wb_overflow),
      .o_error      (wb_error),
      .o_skip       (wb_skip)
  );

endmodule
