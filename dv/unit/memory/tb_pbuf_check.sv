// Pixel buffer reserved-space accounts

module tb_pbuf_check
  import mdp_pkg::*;
#(
    parameter int unsigned PLANE_W = 3,
    parameter int unsigned FILL_W  = 12
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [NUM_PLANES-1:0]              i_flush,
    input logic [NUM_PLANES-1:0][       2:0]  i_reserve,
    input logic [NUM_PLANES-1:0]              i_push,
    input logic [NUM_PLANES-1:0][       3:0]  i_publish,
    input logic [NUM_PLANES-1:0][FILL_W-1:0]  i_level,
    input logic [NUM_PLANES-1:0][FILL_W-1:0]  i_size,
    input logic [NUM_PLANES-1:0][FILL_W-1:0]  i_free,
    input logic [NUM_PLANES-1:0]              i_rotated,
    input logic [NUM_PLANES-1:0][       2:0]  i_pass_release,
    input logic                               i_cmd_read,
    input logic [   PLANE_W-1:0]              i_cmd_plane,
    input logic [           1:0]              i_cmd_words,
    input logic [           2:0]              i_cmd_release
);

  int unarrived_r  [NUM_PLANES];
  int unpublished_r[NUM_PLANES];
  int inflight     [NUM_PLANES];

  // Count reserved words not yet arrived and arrived words not yet published
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (!i_rst_n || i_flush[p]) begin
        unarrived_r[p]   <= 0;
        unpublished_r[p] <= 0;
      end else begin
        unarrived_r[p]   <= unarrived_r[p] + int'(i_reserve[p]) - int'(i_push[p]);
        unpublished_r[p] <= unpublished_r[p] + int'(i_push[p]) - int'(i_publish[p]);
      end
    end
  end

  // Words read and released in the next cycle: a linear grant, the tile that
  // a rotated plane's last pass reads, or the tile that a skipped strip drops
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      inflight[p] = int'(i_pass_release[p]);
      if (i_cmd_read && i_cmd_plane == PLANE_W'(p)) begin
        inflight[p] += i_rotated[p] ? int'(i_cmd_release) : int'(i_cmd_words);
      end
    end
  end

  // Every reserved word is arriving, unarrived, unpublished, readable or being released
  // The free space already counts the reservation that reaches the ring in this cycle.
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    ring_accounts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(i_size[p]) - int'(i_free[p]) == int'(i_reserve[p]) +
        unarrived_r[p] + unpublished_r[p] + int'(i_level[p]) + inflight[p]);
  end

  // A read and a skip of one plane never release in the same cycle
  read_apart_from_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_read |-> i_pass_release[i_cmd_plane] == '0);

endmodule

bind mdp_pbuf tb_pbuf_check #(
    .PLANE_W(PLANE_W),
    .FILL_W (FILL_W)
) u_pbuf_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (flush),
    .i_reserve     (reserve),
    .i_push        (push_plane),
    .i_publish     (publish),
    .i_level       (level),
    .i_size        (ring_size),
    .i_free        (o_plane_free),
    .i_rotated     (rotated),
    .i_pass_release(pass_release),
    .i_cmd_read    (cmd_read_r),
    .i_cmd_plane   (cmd_rplane_r),
    .i_cmd_words   (cmd_rwords_r),
    .i_cmd_release (cmd_rrelease_r)
);
