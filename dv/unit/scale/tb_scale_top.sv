// Scaler testbench top

module tb_scale_top
  import mdp_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_copy,
    input  logic        [      COORD_W-1:0] i_src_w,
    input  logic        [      COORD_W-1:0] i_src_h,
    input  logic        [      COORD_W-1:0] i_out_w,
    input  logic        [      COORD_W-1:0] i_out_h,
    input  logic signed [      PHASE_W-1:0] i_hphase,
    input  logic signed [      PHASE_W-1:0] i_vphase,
    input  logic        [       STEP_W-1:0] i_hstep,
    input  logic        [       STEP_W-1:0] i_vstep,
    input  logic                            i_coef_we,
    input  logic                            i_coef_bank,
    input  logic        [SCALE_PHASE_W-1:0] i_coef_addr,
    input  logic        [ SCALE_COEF_W-1:0] i_vcoef    [SCALE_VTAPS],
    input  logic        [ SCALE_COEF_W-1:0] i_hcoef    [SCALE_HTAPS],
    input  logic                            i_valid,
    output logic                            o_ready,
    input  logic        [       COMP_W-1:0] i_pix      [  VIDEO_PPC][4],
    input  logic        [    VIDEO_PPC-1:0] i_pv,
    input  logic                            i_sol,
    input  logic                            i_eol,
    input  logic                            i_eof,
    output logic                            o_valid,
    input  logic                            i_ready,
    output logic        [       COMP_W-1:0] o_pix      [        PPC][4],
    output logic        [          PPC-1:0] o_pv,
    output logic                            o_premult,
    output logic                            o_sol,
    output logic                            o_eol,
    output logic                            o_eof
);

  scoef_wr_t coef_wr;
  vbeat_t    in_beat;
  beat_t     out_beat;

  // Pack the coefficient write
  always_comb begin
    coef_wr.we   = i_coef_we;
    coef_wr.bank = i_coef_bank;
    coef_wr.addr = i_coef_addr;
    for (int tap = 0; tap < SCALE_VTAPS; tap++) coef_wr.vcoef[tap] = i_vcoef[tap];
    for (int tap = 0; tap < SCALE_HTAPS; tap++) coef_wr.hcoef[tap] = i_hcoef[tap];
  end

  // Pack the input beat
  always_comb begin
    for (int p = 0; p < VIDEO_PPC; p++) begin
      in_beat.pix[p] = {i_pix[p][0], i_pix[p][1], i_pix[p][2], i_pix[p][3]};
    end
    in_beat.pv  = i_pv;
    in_beat.sol = i_sol;
    in_beat.eol = i_eol;
    in_beat.eof = i_eof;
  end

  mdp_scale #(
      .COPIES(COPIES)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (i_start),
      .i_copy   (i_copy),
      .i_src_w  (i_src_w),
      .i_src_h  (i_src_h),
      .i_out_w  (i_out_w),
      .i_out_h  (i_out_h),
      .i_hphase (i_hphase),
      .i_vphase (i_vphase),
      .i_hstep  (i_hstep),
      .i_vstep  (i_vstep),
      .i_coef_wr(coef_wr),
      .i_valid  (i_valid),
      .o_ready  (o_ready),
      .i_beat   (in_beat),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_beat   (out_beat)
  );

  // Unpack the output beat to the pins of the same names
  tb_beat_out u_out (
      .i_beat(out_beat),
      .*
  );

endmodule
