// Write-back testbench top

module tb_wb_top
  import mdp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Write-back bank
    input  logic                    i_enable,
    input  logic [             2:0] i_src,
    input  logic [             4:0] i_fmt,
    input  logic                    i_csc_en,
    input  logic                    i_scale_en,
    input  logic [  AXI_ADDR_W-1:0] i_base0,
    input  logic [  AXI_ADDR_W-1:0] i_base1,
    input  logic [     PITCH_W-1:0] i_pitch0,
    input  logic [     PITCH_W-1:0] i_pitch1,
    input  logic [     COORD_W-1:0] i_out_w,
    input  logic [     COORD_W-1:0] i_out_h,
    input  logic [      STEP_W-1:0] i_hstep,
    input  logic [      STEP_W-1:0] i_vstep,
    input  logic [     PHASE_W-1:0] i_hphase,
    input  logic [     PHASE_W-1:0] i_vphase,
    input  logic [  CSC_COEF_W-1:0] i_coef       [3][3],
    input  logic [CSC_OFFSET_W-1:0] i_in_off     [3],
    input  logic [CSC_OFFSET_W-1:0] i_out_off    [3],
    input  logic [            15:0] i_idle_cycles,
    // Source settings
    input  logic [ NUM_OUTPUTS-1:0] i_out_enable,
    input  logic [ NUM_OUTPUTS-1:0] i_out_interlaced,
    input  logic [     COORD_W-1:0] i_hact,
    input  logic [     COORD_W-1:0] i_vact,
    input  logic [  NUM_LAYERS-1:0] i_layer_wb,
    input  logic [  NUM_LAYERS-1:0] i_layer_vis,
    input  logic [     COORD_W-1:0] i_win_w,
    input  logic [     COORD_W-1:0] i_win_h,
    // Coefficient copies
    input  logic                    i_coef_we,
    input  logic                    i_coef_bank,
    input  logic [             5:0] i_coef_phase,
    input  logic [SCALE_COEF_W-1:0] i_vcoef      [4],
    input  logic [SCALE_COEF_W-1:0] i_hcoef      [6],
    input  logic                    i_copy_busy,
    // Starts
    input  logic [ NUM_OUTPUTS-1:0] i_frame_start,
    input  logic [ NUM_OUTPUTS-1:0] i_frame_field,
    input  logic                    i_start,
    // One source stream, routed to the blender or layer named by i_src
    input  logic                    i_valid,
    input  logic                    i_blend_ready,
    output logic                    o_layer_ready,
    input  logic [      COMP_W-1:0] i_pix        [2][4],
    input  logic [             1:0] i_pv,
    input  logic                    i_sol,
    input  logic                    i_eol,
    input  logic                    i_eof,
    input  logic [   AXI_QOS_W-1:0] i_qos,
    // AXI
    output logic [    AXI_ID_W-1:0] o_awid,
    output logic [  AXI_ADDR_W-1:0] o_awaddr,
    output logic [   AXI_LEN_W-1:0] o_awlen,
    output logic [             2:0] o_awsize,
    output logic [             1:0] o_awburst,
    output logic                    o_awlock,
    output logic [             3:0] o_awcache,
    output logic [             2:0] o_awprot,
    output logic [   AXI_QOS_W-1:0] o_awqos,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  AXI_DATA_W-1:0] o_wdata,
    output logic [  AXI_STRB_W-1:0] o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    input  logic [    AXI_ID_W-1:0] i_bid,
    input  logic [             1:0] i_bresp,
    input  logic                    i_bvalid,
    output logic                    o_bready,
    // Events
    output logic                    o_busy,
    output logic                    o_done,
    output logic                    o_overflow,
    output logic                    o_error,
    output logic                    o_skip
);

  wb_cfg_t                        cfg;
  out_cfg_t   [NUM_OUTPUTS-1:0]   out_cfg;
  layer_cfg_t [ NUM_LAYERS-1:0]   layer_cfg;
  scoef_wr_t                      scoef_wr;
  beat_t                          beat;
  logic       [NUM_OUTPUTS-1:0]   blend_valid;
  logic       [NUM_OUTPUTS-1:0]   blend_ready;
  beat_t      [NUM_OUTPUTS-1:0]   blend_beat;
  logic       [ NUM_LAYERS-1:0]   layer_valid;
  logic       [ NUM_LAYERS-1:0]   layer_ready;
  beat_t      [ NUM_LAYERS-1:0]   layer_beat;

  // Assemble the banks
  always_comb begin
    cfg = '0;
    cfg.enable = i_enable;
    cfg.src = wb_src_e'(i_src);
    cfg.fmt = fmt_e'(i_fmt);
    cfg.csc_en = i_csc_en;
    cfg.scale_en = i_scale_en;
    cfg.base0 = i_base0;
    cfg.base1 = i_base1;
    cfg.pitch0 = i_pitch0;
    cfg.pitch1 = i_pitch1;
    cfg.out_w = i_out_w;
    cfg.out_h = i_out_h;
    cfg.hstep = i_hstep;
    cfg.vstep = i_vstep;
    cfg.hphase = i_hphase;
    cfg.vphase = i_vphase;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        cfg.csc.coef[i][j] = i_coef[i][j];
      end
      cfg.csc.in_off[i]  = i_in_off[i];
      cfg.csc.out_off[i] = i_out_off[i];
    end
    cfg.idle_cycles = i_idle_cycles;

    out_cfg = '0;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      out_cfg[k].port.enable = i_out_enable[k];
      out_cfg[k].port.interlaced = i_out_interlaced[k];
      out_cfg[k].port.hact = i_hact;
      out_cfg[k].port.vact = i_vact;
    end

    layer_cfg = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_cfg[l].owner = i_layer_wb[l] ? OWNER_WB : OWNER_NONE;
      layer_cfg[l].vis = i_layer_vis[l];
      layer_cfg[l].vis_x1 = i_win_w;
      layer_cfg[l].vis_y1 = i_win_h;
      layer_cfg[l].win_w = i_win_w;
      layer_cfg[l].win_h = i_win_h;
    end

    scoef_wr.we = i_coef_we;
    scoef_wr.bank = i_coef_bank;
    scoef_wr.addr = i_coef_phase;
    for (int t = 0; t < 4; t++) scoef_wr.vcoef[t] = i_vcoef[t];
    for (int t = 0; t < 6; t++) scoef_wr.hcoef[t] = i_hcoef[t];
  end

  // Route the source stream
  always_comb begin
    beat = '0;
    for (int p = 0; p < 2; p++) begin
      beat.pix[p].a  = i_pix[p][0];
      beat.pix[p].c0 = i_pix[p][1];
      beat.pix[p].c1 = i_pix[p][2];
      beat.pix[p].c2 = i_pix[p][3];
    end
    beat.pv  = i_pv;
    beat.sol = i_sol;
    beat.eol = i_eol;
    beat.eof = i_eof;
    blend_valid = '0;
    blend_ready = '0;
    layer_valid = '0;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      blend_beat[k] = beat;
      if (32'(i_src) == k) begin
        blend_valid[k] = i_valid;
        blend_ready[k] = i_blend_ready;
      end
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_beat[l] = beat;
      if (32'(i_src) == l + 2) begin
        layer_valid[l] = i_valid;
      end
    end
    o_layer_ready = 1'b0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (32'(i_src) == l + 2) begin
        o_layer_ready = layer_ready[l];
      end
    end
  end

  // Ports named as on mdp_wb pass straight through
  mdp_wb u_wb (
      .i_cfg        (cfg),
      .i_out_cfg    (out_cfg),
      .i_layer_cfg  (layer_cfg),
      .i_scoef_wr   (scoef_wr),
      .i_blend_valid(blend_valid),
      .i_blend_ready(blend_ready),
      .i_blend_beat (blend_beat),
      .i_layer_valid(layer_valid),
      .o_layer_ready(layer_ready),
      .i_layer_beat (layer_beat),
      .i_qos_write  (i_qos),
      .*
  );

endmodule
