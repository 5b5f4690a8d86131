// Pass sequencer invariants of the write-side proof

module tb_pass_check
  import mdp_pkg::*;
#(
    parameter int unsigned FILL_W = 12
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_rotated,
    input logic [       2:0] i_state,
    input logic [FILL_W-1:0] i_need,
    input logic              i_ready,
    input logic              i_acted,
    input logic              i_last,
    input logic [       2:0] i_release,
    input logic [FILL_W-1:0] i_level
);

  localparam int unsigned TILE_WORDS = TILE_BYTES / AXI_BEAT_BYTES;

  // Pass states as the sequencer codes them
  localparam logic [2:0] PASS_IDLE = 3'd0;
  localparam logic [2:0] PASS_READ = 3'd2;
  localparam logic [2:0] PASS_SKIP = 3'd3;
  localparam logic [2:0] PASS_DONE = 3'd4;

  logic walking;

  assign walking = i_state == PASS_READ || i_state == PASS_SKIP;

  pass_known_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state <= PASS_DONE);

  pass_idle_unrotated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rotated |-> i_state == PASS_IDLE && i_release == '0 && !i_ready);

  pass_needs_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walking ? i_need >= FILL_W'(TILE_WORDS) : i_need == FILL_W'(TILE_WORDS));

  pass_skip_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state == PASS_SKIP |-> i_last);

  // A tile judged ready stays published until the pass acts on it
  pass_ready_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready && !i_acted |-> i_level >= i_need);

  pass_release_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release == '0 || i_release == 3'(TILE_WORDS));

endmodule

bind mdp_pbuf_pass tb_pass_check #(
    .FILL_W(FILL_W)
) u_pass_check (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_rotated(rotated_r),
    .i_state  (state_r),
    .i_need   (need_r),
    .i_ready  (tile_ready_r),
    .i_acted  (acted_r),
    .i_last   (last_r),
    .i_release(release_r),
    .i_level  (i_level)
);
