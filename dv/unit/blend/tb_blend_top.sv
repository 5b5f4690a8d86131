// Blender testbench top

module tb_blend_top
  import mdp_pkg::*;
#(
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [          31:0] i_junk,
    input  logic [          31:0] i_bank_junk,
    input  logic [   COORD_W-1:0] i_hact,
    input  logic [   COORD_W-1:0] i_vact,
    input  logic [PORT_PIX_W-1:0] i_bg_color,
    input  logic [           7:0] i_bg_alpha,
    input  logic [           1:0] i_owner        [NUM_LAYERS],
    input  logic [           1:0] i_zorder       [NUM_LAYERS],
    input  logic [           1:0] i_alpha_mode   [NUM_LAYERS],
    input  logic                  i_vis          [NUM_LAYERS],
    input  logic                  i_src_key_en   [NUM_LAYERS],
    input  logic                  i_dst_key_en   [NUM_LAYERS],
    input  logic [           7:0] i_global_alpha [NUM_LAYERS],
    input  logic [     KEY_W-1:0] i_src_key      [NUM_LAYERS],
    input  logic [     KEY_W-1:0] i_dst_key      [NUM_LAYERS],
    input  logic [   COORD_W-1:0] i_vis_x0       [NUM_LAYERS],
    input  logic [   COORD_W-1:0] i_vis_x1       [NUM_LAYERS],
    input  logic [   COORD_W-1:0] i_vis_y0       [NUM_LAYERS],
    input  logic [   COORD_W-1:0] i_vis_y1       [NUM_LAYERS],
    input  logic                  i_frame_start,
    input  logic                  i_layer_valid  [NUM_LAYERS],
    output logic                  o_layer_ready  [NUM_LAYERS],
    input  logic [    COMP_W-1:0] i_layer_pix    [NUM_LAYERS][PPC][4],
    input  logic [       PPC-1:0] i_layer_pv     [NUM_LAYERS],
    input  logic                  i_layer_premult[NUM_LAYERS],
    input  logic                  i_layer_sol    [NUM_LAYERS],
    input  logic                  i_layer_eol    [NUM_LAYERS],
    input  logic                  i_layer_eof    [NUM_LAYERS],
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [    COMP_W-1:0] o_pix          [       PPC][  4],
    output logic [       PPC-1:0] o_pv,
    output logic                  o_premult,
    output logic                  o_sol,
    output logic                  o_eol,
    output logic                  o_eof
);

  localparam int unsigned OUT_WORDS = ($bits(out_cfg_t) + 31) / 32;
  localparam int unsigned LAYER_WORDS = ($bits(layer_cfg_t) + 31) / 32;
  localparam int unsigned BEAT_WORDS = (BEAT_W + 31) / 32;

  out_cfg_t                    out_cfg;
  layer_cfg_t [NUM_LAYERS-1:0] layer_cfg;
  logic       [NUM_LAYERS-1:0] layer_valid;
  logic       [NUM_LAYERS-1:0] layer_ready;
  beat_t      [NUM_LAYERS-1:0] layer_beat;
  beat_t                       beat;

  // Fill the banks with junk, then set the fields under test
  // The bank junk changes only with the settings, so that the alignment checks,
  // which stop at a change of a layer bank, stay armed through each frame.
  always_comb begin
    out_cfg           = out_cfg_t'({OUT_WORDS{i_bank_junk}});
    out_cfg.port.hact = i_hact;
    out_cfg.port.vact = i_vact;
    out_cfg.bg_color  = i_bg_color;
    out_cfg.bg_alpha  = i_bg_alpha;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      layer_cfg[layer]              = layer_cfg_t'({LAYER_WORDS{i_bank_junk ^ 32'(layer)}});
      layer_cfg[layer].owner        = owner_e'(i_owner[layer]);
      layer_cfg[layer].zorder       = i_zorder[layer];
      layer_cfg[layer].alpha_mode   = alpha_mode_e'(i_alpha_mode[layer]);
      layer_cfg[layer].vis          = i_vis[layer];
      layer_cfg[layer].src_key_en   = i_src_key_en[layer];
      layer_cfg[layer].dst_key_en   = i_dst_key_en[layer];
      layer_cfg[layer].global_alpha = i_global_alpha[layer];
      layer_cfg[layer].src_key      = i_src_key[layer];
      layer_cfg[layer].dst_key      = i_dst_key[layer];
      layer_cfg[layer].vis_x0       = i_vis_x0[layer];
      layer_cfg[layer].vis_x1       = i_vis_x1[layer];
      layer_cfg[layer].vis_y0       = i_vis_y0[layer];
      layer_cfg[layer].vis_y1       = i_vis_y1[layer];
    end
  end

  // Pack the layer beats, junk where the beat carries no pixel
  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      layer_valid[layer]        = i_layer_valid[layer];
      o_layer_ready[layer]      = layer_ready[layer];
      layer_beat[layer]         = beat_t'({BEAT_WORDS{i_junk}});
      layer_beat[layer].pv      = i_layer_pv[layer];
      layer_beat[layer].premult = i_layer_premult[layer];
      layer_beat[layer].sol     = i_layer_sol[layer];
      layer_beat[layer].eol     = i_layer_eol[layer];
      layer_beat[layer].eof     = i_layer_eof[layer];
      for (int p = 0; p < PPC; p++) begin
        layer_beat[layer].pix[p] = {
          i_layer_pix[layer][p][0],
          i_layer_pix[layer][p][1],
          i_layer_pix[layer][p][2],
          i_layer_pix[layer][p][3]
        };
      end
    end
  end

  mdp_blend #(
      .OUTPUT_INDEX(OUTPUT_INDEX)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out_cfg    (out_cfg),
      .i_layer_cfg  (layer_cfg),
      .i_frame_start(i_frame_start),
      .i_layer_valid(layer_valid),
      .o_layer_ready(layer_ready),
      .i_layer_beat (layer_beat),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_beat       (beat)
  );

  // Unpack the output beat
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      o_pix[p][0] = beat.pix[p].a;
      o_pix[p][1] = beat.pix[p].c0;
      o_pix[p][2] = beat.pix[p].c1;
      o_pix[p][3] = beat.pix[p].c2;
    end
    o_pv      = beat.pv;
    o_premult = beat.premult;
    o_sol     = beat.sol;
    o_eol     = beat.eol;
    o_eof     = beat.eof;
  end

endmodule
