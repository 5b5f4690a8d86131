// Blender source terms of one z-order slot

module mdp_blend_source
  import mdp_pkg::*;
(
    input  logic                     i_clk,
    input  pix_t        [   PPC-1:0] i_pix,
    input  logic        [   PPC-1:0] i_mask,
    input  logic                     i_premult,
    input  alpha_mode_e              i_alpha_mode,
    input  logic        [COMP_W-1:0] i_global,
    input  logic                     i_src_key_en,
    input  logic        [ KEY_W-1:0] i_src_key,
    output logic        [   PPC-1:0] o_apply,
    output pix_t        [   PPC-1:0] o_term
);

  localparam int unsigned PRODUCT_W = 2 * COMP_W;
  localparam logic [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1 << (COMP_W - 1));
  localparam int unsigned COLORS = 3;

  typedef logic [COLORS-1:0][COMP_W-1:0] colors_t;

  logic    [PPC-1:0]                               p1_apply_r;
  logic                                            p1_premult_r;
  pix_t    [PPC-1:0]                               p1_pix_r;
  logic    [PPC-1:0][PRODUCT_W-1:0]                p1_alpha_product_r;

  logic    [PPC-1:0]                               p2_apply_r;
  logic                                            p2_premult_r;
  colors_t [PPC-1:0]                               p2_color_r;
  logic    [PPC-1:0][   COMP_W-1:0]                p2_alpha_r;

  logic    [PPC-1:0]                               p3_apply_r;
  logic                                            p3_raw_r;
  colors_t [PPC-1:0]                               p3_color_r;
  logic    [PPC-1:0][   COMP_W-1:0]                p3_alpha_r;
  logic    [PPC-1:0][   COLORS-1:0][PRODUCT_W-1:0] p3_product_r;

  logic    [PPC-1:0]                               p4_apply_r;
  pix_t    [PPC-1:0]                               p4_term_r;

  logic    [PPC-1:0]                               key_hit;
  logic    [PPC-1:0][   COMP_W-1:0]                combined_alpha;
  logic    [PPC-1:0][   COMP_W-1:0]                alpha;
  logic    [PPC-1:0][   COMP_W-1:0]                color_scale;
  colors_t [PPC-1:0]                               scaled_color;

  // Round a product to full scale 4095
  function automatic logic [COMP_W-1:0] fold(input logic [PRODUCT_W-1:0] product);
    return COMP_W'((product + (product >> COMP_W)) >> COMP_W);
  endfunction

  // Match the source key and scale alpha by the global value
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      key_hit[p] = i_src_key_en && ({i_pix[p].c0[COMP_W-1:4], i_pix[p].c1[COMP_W-1:4],
                                     i_pix[p].c2[COMP_W-1:4]} == i_src_key);
    end
  end

  always_ff @(posedge i_clk) begin
    p1_apply_r   <= i_mask & ~key_hit;
    p1_premult_r <= i_premult;
    p1_pix_r     <= i_pix;
    for (int p = 0; p < PPC; p++) begin
      p1_alpha_product_r[p] <= PRODUCT_W'(i_pix[p].a) * PRODUCT_W'(i_global) + ROUND;
    end
  end

  // Select the effective alpha
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      combined_alpha[p] = fold(p1_alpha_product_r[p]);
      case (i_alpha_mode)
        ALPHA_PIXEL:    alpha[p] = p1_pix_r[p].a;
        ALPHA_COMBINED: alpha[p] = combined_alpha[p];
        default:        alpha[p] = i_global;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    p2_apply_r   <= p1_apply_r;
    p2_premult_r <= p1_premult_r;
    p2_alpha_r   <= alpha;
    for (int p = 0; p < PPC; p++) begin
      p2_color_r[p] <= {p1_pix_r[p].c0, p1_pix_r[p].c1, p1_pix_r[p].c2};
    end
  end

  // Scale the color
  // Straight color takes the effective alpha, premultiplied color the global
  // alpha, and premultiplied color in per-pixel mode passes unscaled.
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      color_scale[p] = p2_premult_r ? i_global : p2_alpha_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    p3_apply_r <= p2_apply_r;
    p3_raw_r   <= p2_premult_r && (i_alpha_mode == ALPHA_PIXEL);
    p3_color_r <= p2_color_r;
    p3_alpha_r <= p2_alpha_r;
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COLORS; c++) begin
        p3_product_r[p][c] <= PRODUCT_W'(p2_color_r[p][c]) * PRODUCT_W'(color_scale[p]) + ROUND;
      end
    end
  end

  // Round the source terms
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COLORS; c++) begin
        scaled_color[p][c] = p3_raw_r ? p3_color_r[p][c] : fold(p3_product_r[p][c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    p4_apply_r <= p3_apply_r;
    for (int p = 0; p < PPC; p++) begin
      p4_term_r[p] <= {p3_alpha_r[p], scaled_color[p]};
    end
  end

  assign o_apply = p4_apply_r;
  assign o_term  = p4_term_r;

endmodule
