// Cover points of write-back's checker rules

module tb_regs_cover
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_OWNERS-1:0]            i_reject,
    input logic [NUM_OWNERS-1:0][RULE_W-1:0] i_cause
);

  // Hit here because no top-level test yet commits a write-back program that
  // breaks a rule; the labels match those of the top-level cover plan.
  logic [RULE_W-1:0] wb_cause;

  assign wb_cause = i_reject[OWNER_WB_INDEX] ? i_cause[OWNER_WB_INDEX] : '0;

  wb_reject_source :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_cause[0]);

  wb_reject_format :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_cause[2]);

  wb_reject_scale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_cause[3]);

  wb_reject_pitch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_cause[4]);

  wb_reject_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_cause[5]);

endmodule

bind mdp_regs_commit tb_regs_cover u_regs_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_reject(o_reject),
    .i_cause (i_cause)
);
