// Eight-to-two pixel gearbox

module mdp_layer_gearbox
  import mdp_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_start,
    input  logic   i_valid,
    output logic   o_ready,
    input  vbeat_t i_beat,
    output logic   o_valid,
    input  logic   i_ready,
    output beat_t  o_beat
);

  localparam int unsigned PAIRS = VIDEO_PPC / PPC;
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  logic                held_valid_r;
  vbeat_t              held_r;
  logic   [PAIR_W-1:0] pair_r;
  logic   [PAIR_W-1:0] last_pair_r;
  logic   [PAIR_W-1:0] in_last_pair;
  logic                at_last;
  logic                load;
  logic                stalled;

  // Find the last pair holding a pixel
  // Valid pixels of a beat always form a prefix from pix[0].
  always_comb begin
    in_last_pair = '0;
    for (int q = 1; q < PAIRS; q++) begin
      if (i_beat.pv[PPC*q]) begin
        in_last_pair = PAIR_W'(q);
      end
    end
  end

  // Take a new beat with the last pair of the held one
  assign at_last = pair_r == last_pair_r;
  assign o_ready = i_rst_n && !i_start && (!held_valid_r || (i_ready && at_last));
  assign load = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      held_valid_r <= 1'b0;
      pair_r       <= '0;
    end else if (load) begin
      held_valid_r <= 1'b1;
      pair_r       <= '0;
    end else if (o_valid && i_ready) begin
      held_valid_r <= !at_last;
      pair_r       <= pair_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      held_r      <= i_beat;
      last_pair_r <= in_last_pair;
    end
  end

  // Present one pair at a time
  assign o_valid = held_valid_r;

  always_comb begin
    o_beat.pix     = held_r.pix[PPC*pair_r+:PPC];
    o_beat.pv      = held_r.pv[PPC*pair_r+:PPC];
    o_beat.premult = 1'b0;
    o_beat.sol     = held_r.sol && (pair_r == '0);
    o_beat.eol     = held_r.eol && at_last;
    o_beat.eof     = held_r.eof && at_last;
  end

  // Assertions
  assign stalled = o_valid && !i_ready && !i_start;

  gearbox_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled |=> o_valid && $stable(o_beat));

  gearbox_pixels_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_beat.pv & (i_beat.pv + 1'b1)) == '0);

  gearbox_first_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_beat.pv[0]);

  gearbox_full_beats_inside_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_beat.eol |-> &i_beat.pv);

endmodule
