// Color matrix testbench top

module tb_csc_top
  import mdp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_enable,
    input  logic                    i_range_en,
    input  logic [  CSC_COEF_W-1:0] i_coef    [  3][3],
    input  logic [CSC_OFFSET_W-1:0] i_in_off  [  3],
    input  logic [CSC_OFFSET_W-1:0] i_out_off [  3],
    input  logic                    i_y_en,
    input  logic [             2:0] i_y_range,
    input  logic                    i_uv_en,
    input  logic [             2:0] i_uv_range,
    input  logic                    i_valid,
    output logic                    o_ready,
    input  logic [      COMP_W-1:0] i_pix     [PPC][4],
    input  logic [         PPC-1:0] i_pv,
    input  logic                    i_premult,
    input  logic                    i_sol,
    input  logic                    i_eol,
    input  logic                    i_eof,
    output logic                    o_valid,
    input  logic                    i_ready,
    output logic [      COMP_W-1:0] o_pix     [PPC][4],
    output logic [         PPC-1:0] o_pv,
    output logic                    o_premult,
    output logic                    o_sol,
    output logic                    o_eol,
    output logic                    o_eof
);

  csc_cfg_t   csc;
  range_map_t range_map;
  beat_t      in_beat;
  beat_t      out_beat;

  // Pack the settings, C[i][j] weighting input j in output i
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) csc.coef[i][j] = i_coef[i][j];
      csc.in_off[i]  = i_in_off[i];
      csc.out_off[i] = i_out_off[i];
    end
    range_map.y_en     = i_y_en;
    range_map.y_range  = i_y_range;
    range_map.uv_en    = i_uv_en;
    range_map.uv_range = i_uv_range;
  end

  // Pack the input beat
  always_comb begin
    for (int p = 0; p < PPC; p++)
    in_beat.pix[p] = {i_pix[p][0], i_pix[p][1], i_pix[p][2], i_pix[p][3]};
    in_beat.pv      = i_pv;
    in_beat.premult = i_premult;
    in_beat.sol     = i_sol;
    in_beat.eol     = i_eol;
    in_beat.eof     = i_eof;
  end

  mdp_csc u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_enable   (i_enable),
      .i_range_en (i_range_en),
      .i_csc      (csc),
      .i_range_map(range_map),
      .i_valid    (i_valid),
      .o_ready    (o_ready),
      .i_beat     (in_beat),
      .o_valid    (o_valid),
      .i_ready    (i_ready),
      .o_beat     (out_beat)
  );

  // Unpack the output beat to the pins of the same names
  tb_beat_out u_out (
      .i_beat(out_beat),
      .*
  );

endmodule
