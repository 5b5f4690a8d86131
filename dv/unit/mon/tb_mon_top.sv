// Monitor testbench top

module tb_mon_top
  import mdp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_crc_valid,
    output logic [     CRC_W-1:0] o_crc_result,
    output logic                  o_crc_mismatch,
    output logic                  o_frozen,
    input  logic                  i_vp_clk,
    input  logic                  i_vp_rst_n,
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
    input  logic                  i_cfg_crc_en,
    input  logic                  i_cfg_crc_check_en,
    input  logic                  i_cfg_freeze_en,
    input  logic [  FREEZE_W-1:0] i_cfg_freeze_frames,
    input  logic [   COORD_W-1:0] i_cfg_crc_x0,
    input  logic [   COORD_W-1:0] i_cfg_crc_x1,
    input  logic [   COORD_W-1:0] i_cfg_crc_y0,
    input  logic [   COORD_W-1:0] i_cfg_crc_y1,
    input  logic [     CRC_W-1:0] i_cfg_crc_expect,
    input  logic                  i_frame_pulse,
    input  logic                  i_active,
    input  logic [   COORD_W-1:0] i_line,
    input  logic [   COORD_W-1:0] i_pair,
    input  logic                  i_field,
    input  logic [PORT_PIX_W-1:0] i_data_left,
    input  logic [PORT_PIX_W-1:0] i_data_right
);

  port_cfg_t           port_cfg;
  port_pix_t [PPC-1:0] data;

  // Assemble the settings in force and the pair
  always_comb begin
    port_cfg.enable          = i_cfg_enable;
    port_cfg.interlaced      = i_cfg_interlaced;
    port_cfg.hsync_pol       = i_cfg_hsync_pol;
    port_cfg.vsync_pol       = i_cfg_vsync_pol;
    port_cfg.de_pol          = i_cfg_de_pol;
    port_cfg.hact            = i_cfg_hact;
    port_cfg.htotal          = i_cfg_htotal;
    port_cfg.hsync_start     = i_cfg_hsync_start;
    port_cfg.hsync_end       = i_cfg_hsync_end;
    port_cfg.vact            = i_cfg_vact;
    port_cfg.vtotal0         = i_cfg_vtotal0;
    port_cfg.vtotal1         = i_cfg_vtotal1;
    port_cfg.vsync_start     = i_cfg_vsync_start;
    port_cfg.vsync_end       = i_cfg_vsync_end;
    port_cfg.commit_line     = i_cfg_commit_line;
    port_cfg.underflow_color = i_cfg_underflow_color;
    port_cfg.crc_en          = i_cfg_crc_en;
    port_cfg.crc_check_en    = i_cfg_crc_check_en;
    port_cfg.freeze_en       = i_cfg_freeze_en;
    port_cfg.freeze_frames   = i_cfg_freeze_frames;
    port_cfg.crc_x0          = i_cfg_crc_x0;
    port_cfg.crc_x1          = i_cfg_crc_x1;
    port_cfg.crc_y0          = i_cfg_crc_y0;
    port_cfg.crc_y1          = i_cfg_crc_y1;
    port_cfg.crc_expect      = i_cfg_crc_expect;
    data[0]                  = i_data_left;
    data[1]                  = i_data_right;
  end

  mdp_mon u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_crc_valid   (o_crc_valid),
      .o_crc_result  (o_crc_result),
      .o_crc_mismatch(o_crc_mismatch),
      .o_frozen      (o_frozen),
      .i_vp_clk      (i_vp_clk),
      .i_vp_rst_n    (i_vp_rst_n),
      .i_port_cfg    (port_cfg),
      .i_frame_pulse (i_frame_pulse),
      .i_active      (i_active),
      .i_line        (i_line),
      .i_pair        (i_pair),
      .i_field       (i_field),
      .i_data        (data)
  );

endmodule
