// Video port testbench top

module tb_vp
  import mdp_pkg::*;
(
    // Core side
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_cfg_enable,
    input  logic                  i_cfg_interlaced,
    input  logic                  i_cfg_hsync_pol,
    input  logic                  i_cfg_vsync_pol,
    input  logic                  i_cfg_de_pol,
    input  logic [   COORD_W-1:0] i_cfg_hact,
    input  logic [   COORD_W-1:0] i_cfg_htotal,
    input  logic [   COORD_W-1:0] i_cfg_hsync_start,
    input  logic [   COORD_W-1:0] i_cfg_hsync_end,
    input  logic [   COORD_W-1:0] i_cfg_vact,
    input  logic [   COORD_W-1:0] i_cfg_vtotal0,
    input  logic [   COORD_W-1:0] i_cfg_vtotal1,
    input  logic [   COORD_W-1:0] i_cfg_vsync_start,
    input  logic [   COORD_W-1:0] i_cfg_vsync_end,
    input  logic [   COORD_W-1:0] i_cfg_commit_line,
    input  logic [PORT_PIX_W-1:0] i_cfg_underflow_color,
    input  logic [     CRC_W-1:0] i_cfg_crc_expect,
    input  logic [          31:0] i_cfg_filler,
    input  logic                  i_port_cfg_send,
    input  logic                  i_frame_start,
    input  logic                  i_frame_field,
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [PORT_PIX_W-1:0] i_pix0,
    input  logic [PORT_PIX_W-1:0] i_pix1,
    input  logic                  i_sol,
    input  logic                  i_eol,
    input  logic                  i_eof,
    output logic                  o_commit_evt,
    output logic                  o_field_evt,
    output logic                  o_port_running,
    output logic                  o_underflow_valid,
    output logic [          15:0] o_underflow_pixels,
    // Port side
    input  logic                  i_vp_clk,
    input  logic                  i_vp_rst_n,
    output logic                  o_hsync,
    output logic                  o_vsync,
    output logic                  o_de,
    output logic                  o_field,
    output logic [PORT_PIX_W-1:0] o_data0,
    output logic [PORT_PIX_W-1:0] o_data1,
    output logic                  o_frame_pulse,
    output logic                  o_active,
    output logic [   COORD_W-1:0] o_line,
    output logic [   COORD_W-1:0] o_pair,
    output logic                  o_pc_enable,
    output logic                  o_pc_interlaced,
    output logic                  o_pc_hsync_pol,
    output logic                  o_pc_vsync_pol,
    output logic                  o_pc_de_pol,
    output logic [   COORD_W-1:0] o_pc_hact,
    output logic [   COORD_W-1:0] o_pc_htotal,
    output logic [   COORD_W-1:0] o_pc_hsync_start,
    output logic [   COORD_W-1:0] o_pc_hsync_end,
    output logic [   COORD_W-1:0] o_pc_vact,
    output logic [   COORD_W-1:0] o_pc_vtotal0,
    output logic [   COORD_W-1:0] o_pc_vtotal1,
    output logic [   COORD_W-1:0] o_pc_vsync_start,
    output logic [   COORD_W-1:0] o_pc_vsync_end,
    output logic [   COORD_W-1:0] o_pc_commit_line,
    output logic [PORT_PIX_W-1:0] o_pc_underflow_color,
    output logic [     CRC_W-1:0] o_pc_crc_expect
);

  out_cfg_t             out_cfg;
  port_beat_t           beat;
  port_pix_t  [PPC-1:0] data;
  port_cfg_t            port_cfg;

  // Fill the fields the port does not use with changing values
  always_comb begin
    out_cfg                      = '0;
    out_cfg.port.enable          = i_cfg_enable;
    out_cfg.port.interlaced      = i_cfg_interlaced;
    out_cfg.port.hsync_pol       = i_cfg_hsync_pol;
    out_cfg.port.vsync_pol       = i_cfg_vsync_pol;
    out_cfg.port.de_pol          = i_cfg_de_pol;
    out_cfg.port.hact            = i_cfg_hact;
    out_cfg.port.htotal          = i_cfg_htotal;
    out_cfg.port.hsync_start     = i_cfg_hsync_start;
    out_cfg.port.hsync_end       = i_cfg_hsync_end;
    out_cfg.port.vact            = i_cfg_vact;
    out_cfg.port.vtotal0         = i_cfg_vtotal0;
    out_cfg.port.vtotal1         = i_cfg_vtotal1;
    out_cfg.port.vsync_start     = i_cfg_vsync_start;
    out_cfg.port.vsync_end       = i_cfg_vsync_end;
    out_cfg.port.commit_line     = i_cfg_commit_line;
    out_cfg.port.underflow_color = i_cfg_underflow_color;
    out_cfg.port.crc_expect      = i_cfg_crc_expect;
    out_cfg.port.crc_x0          = i_cfg_filler[15:0];
    out_cfg.port.crc_y1          = i_cfg_filler[31:16];
    out_cfg.line_budget          = i_cfg_filler[31:16];
    out_cfg.bg_color             = {i_cfg_filler[29:0]};
  end

  assign beat.pix[0] = i_pix0;
  assign beat.pix[1] = i_pix1;
  assign beat.sol    = i_sol;
  assign beat.eol    = i_eol;
  assign beat.eof    = i_eof;

  mdp_vp u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_out_cfg         (out_cfg),
      .i_port_cfg_send   (i_port_cfg_send),
      .i_frame_start     (i_frame_start),
      .i_frame_field     (i_frame_field),
      .i_valid           (i_valid),
      .o_ready           (o_ready),
      .i_beat            (beat),
      .o_commit_evt      (o_commit_evt),
      .o_field_evt       (o_field_evt),
      .o_port_running    (o_port_running),
      .o_underflow_valid (o_underflow_valid),
      .o_underflow_pixels(o_underflow_pixels),
      .i_vp_clk          (i_vp_clk),
      .i_vp_rst_n        (i_vp_rst_n),
      .o_hsync           (o_hsync),
      .o_vsync           (o_vsync),
      .o_de              (o_de),
      .o_field           (o_field),
      .o_data            (data),
      .o_port_cfg        (port_cfg),
      .o_frame_pulse     (o_frame_pulse),
      .o_active          (o_active),
      .o_line            (o_line),
      .o_pair            (o_pair)
  );

  // The monitor settings other than the expected CRC pass through untouched
  logic unused_port_cfg;
  assign unused_port_cfg = ^{port_cfg.crc_en, port_cfg.crc_check_en, port_cfg.freeze_en,
                             port_cfg.freeze_frames, port_cfg.crc_x0, port_cfg.crc_x1,
                             port_cfg.crc_y0, port_cfg.crc_y1};

  assign o_data0 = data[0];
  assign o_data1 = data[1];
  assign o_pc_enable = port_cfg.enable;
  assign o_pc_interlaced = port_cfg.interlaced;
  assign o_pc_hsync_pol = port_cfg.hsync_pol;
  assign o_pc_vsync_pol = port_cfg.vsync_pol;
  assign o_pc_de_pol = port_cfg.de_pol;
  assign o_pc_hact = port_cfg.hact;
  assign o_pc_htotal = port_cfg.htotal;
  assign o_pc_hsync_start = port_cfg.hsync_start;
  assign o_pc_hsync_end = port_cfg.hsync_end;
  assign o_pc_vact = port_cfg.vact;
  assign o_pc_vtotal0 = port_cfg.vtotal0;
  assign o_pc_vtotal1 = port_cfg.vtotal1;
  assign o_pc_vsync_start = port_cfg.vsync_start;
  assign o_pc_vsync_end = port_cfg.vsync_end;
  assign o_pc_commit_line = port_cfg.commit_line;
  assign o_pc_underflow_color = port_cfg.underflow_color;
  assign o_pc_crc_expect = port_cfg.crc_expect;

endmodule
