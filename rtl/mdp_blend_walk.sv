// Blender raster walk

module mdp_blend_walk
  import mdp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  logic [   COORD_W-1:0]              i_hact,
    input  logic [   COORD_W-1:0]              i_vact,
    input  logic [NUM_LAYERS-1:0]              i_layer_on,
    input  logic [NUM_LAYERS-1:0][COORD_W-1:0] i_vis_x0,
    input  logic [NUM_LAYERS-1:0][COORD_W-1:0] i_vis_x1,
    input  logic [NUM_LAYERS-1:0][COORD_W-1:0] i_vis_y0,
    input  logic [NUM_LAYERS-1:0][COORD_W-1:0] i_vis_y1,
    input  logic                               i_take,
    output logic                               o_valid,
    output logic [NUM_LAYERS-1:0]              o_need,
    output logic [NUM_LAYERS-1:0][    PPC-1:0] o_mask,
    output logic [NUM_LAYERS-1:0]              o_layer_sol,
    output logic [NUM_LAYERS-1:0]              o_layer_eol,
    output logic                               o_sol,
    output logic                               o_eol,
    output logic                               o_eof
);

  localparam int unsigned PAIR_W = COORD_W - 1;
  localparam int unsigned START_DELAY = 3;

  logic [START_DELAY-1:0]             start_r;
  logic [     PAIR_W-1:0]             last_x_r;
  logic [    COORD_W-1:0]             last_y_r;
  logic                               size_ok_r;
  logic [ NUM_LAYERS-1:0][PAIR_W-1:0] last_pair_r;

  logic                               pos_valid_r;
  logic [     PAIR_W-1:0]             pos_x_r;
  logic [    COORD_W-1:0]             pos_y_r;

  logic                               tok_valid_r;
  logic [ NUM_LAYERS-1:0]             tok_need_r;
  logic [ NUM_LAYERS-1:0][   PPC-1:0] tok_mask_r;
  logic [ NUM_LAYERS-1:0]             tok_layer_sol_r;
  logic [ NUM_LAYERS-1:0]             tok_layer_eol_r;
  logic                               tok_sol_r;
  logic                               tok_eol_r;
  logic                               tok_eof_r;

  logic                               load;
  logic                               at_last_x;
  logic                               at_last_y;
  logic [ NUM_LAYERS-1:0]             need;
  logic [ NUM_LAYERS-1:0][   PPC-1:0] mask;
  logic [ NUM_LAYERS-1:0]             at_first_pair;
  logic [ NUM_LAYERS-1:0]             at_last_pair;

  // Derive the frame limits
  // The walk starts a few cycles after the frame start, so that these
  // registered limits and the caller's registered copy of the banks already
  // hold the values of the new frame. An odd HACT, which only a disabled
  // output can have, ends each row on a half pair, as the layers do.
  always_ff @(posedge i_clk) begin
    last_x_r  <= PAIR_W'((i_hact - 1'b1) >> 1);
    last_y_r  <= i_vact - 1'b1;
    size_ok_r <= (i_hact != '0) && (i_vact != '0);
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      last_pair_r[layer] <= PAIR_W'((i_vis_x1[layer] - 1'b1) >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
    end else if (i_start) begin
      start_r <= START_DELAY'(1);
    end else begin
      start_r <= start_r << 1;
    end
  end

  // Place the pair in every window
  assign at_last_x = (pos_x_r == last_x_r);
  assign at_last_y = (pos_y_r == last_y_r);

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      at_first_pair[layer] = (pos_x_r == i_vis_x0[layer][COORD_W-1:1]);
      at_last_pair[layer] = (pos_x_r == last_pair_r[layer]);
      need[layer] = i_layer_on[layer]
          && (pos_y_r >= i_vis_y0[layer]) && (pos_y_r < i_vis_y1[layer])
          && (pos_x_r >= i_vis_x0[layer][COORD_W-1:1]) && ({pos_x_r, 1'b0} < i_vis_x1[layer]);
      mask[layer][0] = need[layer] && !(i_vis_x0[layer][0] && at_first_pair[layer]);
      mask[layer][1] = need[layer] && !(i_vis_x1[layer][0] && at_last_pair[layer]);
    end
  end

  // Step through the active area
  assign load = pos_valid_r && (!tok_valid_r || i_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pos_valid_r <= 1'b0;
      pos_x_r     <= '0;
      pos_y_r     <= '0;
    end else if (start_r[START_DELAY-1]) begin
      pos_valid_r <= size_ok_r;
    end else if (load) begin
      if (at_last_x) begin
        pos_x_r <= '0;
        pos_y_r <= pos_y_r + 1'b1;
        if (at_last_y) begin
          pos_valid_r <= 1'b0;
        end
      end else begin
        pos_x_r <= pos_x_r + 1'b1;
      end
    end
  end

  // Hold the next position token
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      tok_valid_r <= 1'b0;
    end else if (load) begin
      tok_valid_r <= 1'b1;
    end else if (i_take) begin
      tok_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tok_need_r      <= need;
      tok_mask_r      <= mask;
      tok_layer_sol_r <= at_first_pair;
      tok_layer_eol_r <= at_last_pair;
      tok_sol_r       <= (pos_x_r == '0);
      tok_eol_r       <= at_last_x;
      tok_eof_r       <= at_last_x && at_last_y;
    end
  end

  assign o_valid     = tok_valid_r;
  assign o_need      = tok_need_r;
  assign o_mask      = tok_mask_r;
  assign o_layer_sol = tok_layer_sol_r;
  assign o_layer_eol = tok_layer_eol_r;
  assign o_sol       = tok_sol_r;
  assign o_eol       = tok_eol_r;
  assign o_eof       = tok_eof_r;

  // Assertions
  walk_take_needs_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> tok_valid_r);

  walk_token_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_valid_r && !i_take && !i_start |=> tok_valid_r && $stable(
      tok_need_r
  ) && $stable(
      tok_mask_r
  ));

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_token_check
    walk_mask_inside_need :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tok_valid_r && !tok_need_r[layer] |-> tok_mask_r[layer] == '0);

    walk_needed_pair_has_pixel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tok_valid_r && tok_need_r[layer] |-> tok_mask_r[layer] != '0);
  end

endmodule
