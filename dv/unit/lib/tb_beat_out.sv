// Output beat to testbench pins

module tb_beat_out
  import mdp_pkg::*;
(
    input  beat_t              i_beat,
    output logic  [COMP_W-1:0] o_pix    [PPC][4],
    output logic  [   PPC-1:0] o_pv,
    output logic               o_premult,
    output logic               o_sol,
    output logic               o_eol,
    output logic               o_eof
);

  // Unpack the pixels and flags
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      o_pix[p][0] = i_beat.pix[p].a;
      o_pix[p][1] = i_beat.pix[p].c0;
      o_pix[p][2] = i_beat.pix[p].c1;
      o_pix[p][3] = i_beat.pix[p].c2;
    end
    o_pv      = i_beat.pv;
    o_premult = i_beat.premult;
    o_sol     = i_beat.sol;
    o_eol     = i_beat.eol;
    o_eof     = i_beat.eof;
  end

endmodule
