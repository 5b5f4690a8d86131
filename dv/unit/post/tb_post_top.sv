// Post-processing testbench top

module tb_post_top
  import mdp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [            31:0] i_junk,
    input  logic                    i_csc_en,
    input  logic                    i_gamma_en,
    input  logic [             1:0] i_dither,
    input  logic [  CSC_COEF_W-1:0] i_coef       [  3][3],
    input  logic [CSC_OFFSET_W-1:0] i_in_off     [  3],
    input  logic [CSC_OFFSET_W-1:0] i_out_off    [  3],
    input  logic                    i_frame_start,
    input  logic                    i_gamma_we,
    input  logic [    GAMMA_AW-1:0] i_gamma_addr,
    input  logic [     GAMMA_W-1:0] i_gamma_data [  3],
    input  logic                    i_valid,
    output logic                    o_ready,
    input  logic [      COMP_W-1:0] i_pix        [PPC][3],
    input  logic                    i_sol,
    input  logic                    i_eol,
    input  logic                    i_eof,
    output logic                    o_valid,
    input  logic                    i_ready,
    output logic [ PORT_COMP_W-1:0] o_pix        [PPC][3],
    output logic                    o_sol,
    output logic                    o_eol,
    output logic                    o_eof
);

  localparam int unsigned OUT_WORDS = ($bits(out_cfg_t) + 31) / 32;
  localparam int unsigned BEAT_WORDS = (BEAT_W + 31) / 32;

  out_cfg_t   out_cfg;
  gamma_wr_t  gamma_wr;
  beat_t      beat;
  port_beat_t port_beat;

  // Fill the bank and the beat with junk, then set the fields under test
  // Matrix indices are row i (output component) and column j (input
  // component), with index 0 for c0.
  always_comb begin
    out_cfg          = out_cfg_t'({OUT_WORDS{i_junk}});
    out_cfg.csc_en   = i_csc_en;
    out_cfg.gamma_en = i_gamma_en;
    out_cfg.dither   = dither_e'(i_dither);
    for (int i = 0; i < 3; i++) begin
      out_cfg.csc.in_off[i]  = i_in_off[i];
      out_cfg.csc.out_off[i] = i_out_off[i];
      for (int j = 0; j < 3; j++) begin
        out_cfg.csc.coef[i][j] = i_coef[i][j];
      end
    end

    gamma_wr      = gamma_wr_t'({2{i_junk}});
    gamma_wr.we   = i_gamma_we;
    gamma_wr.addr = i_gamma_addr;
    gamma_wr.data = {i_gamma_data[0], i_gamma_data[1], i_gamma_data[2]};

    beat          = beat_t'({BEAT_WORDS{i_junk}});
    beat.sol      = i_sol;
    beat.eol      = i_eol;
    beat.eof      = i_eof;
    for (int p = 0; p < PPC; p++) begin
      beat.pix[p].c0 = i_pix[p][0];
      beat.pix[p].c1 = i_pix[p][1];
      beat.pix[p].c2 = i_pix[p][2];
    end
  end

  mdp_post #(
      .OUTPUT_INDEX(0)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out_cfg    (out_cfg),
      .i_frame_start(i_frame_start),
      .i_gamma_wr   (gamma_wr),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_beat       (beat),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_beat       (port_beat)
  );

  // Unpack the port beat
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      o_pix[p][0] = port_beat.pix[p].c0;
      o_pix[p][1] = port_beat.pix[p].c1;
      o_pix[p][2] = port_beat.pix[p].c2;
    end
    o_sol = port_beat.sol;
    o_eol = port_beat.eol;
    o_eof = port_beat.eof;
  end

endmodule
