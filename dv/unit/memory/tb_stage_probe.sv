// Staging queue probe

module tb_stage_probe #(
    parameter int unsigned COUNT_W = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [COUNT_W-1:0] i_count
);

  import "DPI-C" function void tb_stage_count(input int count);

  // Report the occupancy of every cycle out of reset
  always_ff @(posedge i_clk) begin
    if (i_rst_n) tb_stage_count(int'(i_count));
  end

endmodule

bind mdp_pbuf_stage tb_stage_probe #(
    .COUNT_W(STAGE_COUNT_W)
) u_stage_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_count(o_count)
);
