// Layer output stage

module mdp_layer_out
  import mdp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_show,
    input  logic  [   COORD_W-1:0] i_vis_x0,
    input  logic  [   COORD_W-1:0] i_vis_x1,
    input  logic  [   COORD_W-1:0] i_vis_y0,
    input  logic  [   COORD_W-1:0] i_vis_y1,
    input  logic  [PORT_PIX_W-1:0] i_fill_color,
    input  logic                   i_hit,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  beat_t                  i_beat,
    output logic                   o_valid,
    input  logic                   i_ready,
    output beat_t                  o_beat
);

  localparam int unsigned PAIR_W = COORD_W - 1;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_LEVEL_W = $clog2(SKID_DEPTH + 1);

  logic                     skid_rst_n;
  logic                     skid_valid;
  logic                     skid_pop;
  beat_t                    skid_beat;
  logic  [SKID_LEVEL_W-1:0] skid_level_unused;

  logic                     running_r;
  logic                     hit_r;
  logic                     x0_odd_r;
  logic                     x1_odd_r;
  logic  [      PAIR_W-1:0] first_pair_r;
  logic  [      PAIR_W-1:0] last_pair_r;
  logic  [     COORD_W-1:0] last_row_r;
  logic  [      PAIR_W-1:0] pair_r;
  logic  [     COORD_W-1:0] row_r;
  pix_t                     fill_pix_r;
  pix_t                     carry_r;
  logic                     carry_premult_r;
  logic                     out_valid_r;
  beat_t                    out_beat_r;

  logic  [      PAIR_W-1:0] last_pair;
  logic                     at_first;
  logic                     at_last;
  logic                     at_last_row;
  logic                     tail;
  logic                     fill;
  logic                     load;
  logic                     advance;
  beat_t                    next_beat;
  logic                     stalled;

  // Decouple the ready path
  // A two-entry FIFO keeps i_ready away from the upstream pipeline and still
  // passes a beat every cycle.
  assign skid_rst_n = i_rst_n && !i_start;

  mdp_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(skid_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_beat),
      .o_valid(skid_valid),
      .i_ready(skid_pop),
      .o_data (skid_beat),
      .o_level(skid_level_unused)
  );

  // Locate the next pair
  assign last_pair = i_vis_x1[COORD_W-1:1] - PAIR_W'(!i_vis_x1[0]);
  assign at_first = pair_r == first_pair_r;
  assign at_last = pair_r == last_pair_r;
  assign at_last_row = row_r == last_row_r;

  // Choose the source of the next beat
  // With an odd window start and an even width the last pair of a row holds
  // only the carried pixel and takes no input beat. A hit takes effect in its
  // own cycle, so no beat loaded after it shows layer pixels.
  assign tail = x0_odd_r && x1_odd_r && at_last;
  assign fill = hit_r || i_hit;
  assign load = !out_valid_r || i_ready;
  assign advance = running_r && load && (fill || tail || skid_valid);
  assign skid_pop = fill || (running_r && load && !tail);

  // Build the next beat
  always_comb begin
    next_beat = out_beat_r;
    if (fill) begin
      next_beat.pix = {PPC{fill_pix_r}};
      next_beat.premult = 1'b0;
    end else if (x0_odd_r) begin
      next_beat.pix[0]  = carry_r;
      next_beat.pix[1]  = skid_beat.pix[0];
      next_beat.premult = tail ? carry_premult_r : skid_beat.premult;
    end else begin
      next_beat.pix = skid_beat.pix;
      next_beat.premult = skid_beat.premult;
    end
    next_beat.pv[0] = !(at_first && x0_odd_r);
    next_beat.pv[1] = !(at_last && x1_odd_r);
    next_beat.sol   = at_first;
    next_beat.eol   = at_last;
    next_beat.eof   = at_last && at_last_row;
  end

  // Walk the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r    <= 1'b0;
      hit_r        <= 1'b0;
      x0_odd_r     <= 1'b0;
      x1_odd_r     <= 1'b0;
      first_pair_r <= '0;
      last_pair_r  <= '0;
      last_row_r   <= '0;
      pair_r       <= '0;
      row_r        <= '0;
    end else if (i_start) begin
      running_r    <= i_show;
      hit_r        <= 1'b0;
      x0_odd_r     <= i_vis_x0[0];
      x1_odd_r     <= i_vis_x1[0];
      first_pair_r <= i_vis_x0[COORD_W-1:1];
      last_pair_r  <= last_pair;
      last_row_r   <= i_vis_y1 - 1'b1;
      pair_r       <= i_vis_x0[COORD_W-1:1];
      row_r        <= i_vis_y0;
    end else begin
      if (i_hit) begin
        hit_r <= 1'b1;
      end
      if (advance) begin
        if (at_last) begin
          pair_r <= first_pair_r;
          row_r  <= row_r + 1'b1;
          if (at_last_row) begin
            running_r <= 1'b0;
          end
        end else begin
          pair_r <= pair_r + 1'b1;
        end
      end
    end
  end

  // Expand the fill color
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fill_pix_r.a  <= COMP_W'(COMP_MAX);
      fill_pix_r.c0 <= expand10(i_fill_color[3*PORT_COMP_W-1:2*PORT_COMP_W]);
      fill_pix_r.c1 <= expand10(i_fill_color[2*PORT_COMP_W-1:PORT_COMP_W]);
      fill_pix_r.c2 <= expand10(i_fill_color[PORT_COMP_W-1:0]);
    end
  end

  // Carry the right pixel of each input beat
  always_ff @(posedge i_clk) begin
    if (advance && !fill && !tail) begin
      carry_r         <= skid_beat.pix[1];
      carry_premult_r <= skid_beat.premult;
    end
  end

  // Hold the output beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_beat_r <= next_beat;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

  assign stalled = o_valid && !i_ready && !i_start;

  beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled |=> o_valid && $stable(o_beat));

  nothing_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !running_r && load && !i_start |=> !o_valid);

  fill_at_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_r && running_r && !i_start |=> o_valid);

  input_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !fill && !tail |-> skid_beat.sol == at_first);

  input_row_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !fill && !tail |->
      skid_beat.eol == (at_last || (x0_odd_r && x1_odd_r && pair_r + 1'b1 == last_pair_r)));

  input_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !fill && !tail |-> skid_beat.eof == (skid_beat.eol && at_last_row));

  input_pixels_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !fill && !tail |->
      skid_beat.pv == {!(skid_beat.eol && (x0_odd_r ^ x1_odd_r)), 1'b1});

endmodule
