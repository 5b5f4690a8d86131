// Blender stage of one z-order slot

module mdp_blend_stage
  import mdp_pkg::*;
(
    input  logic             i_clk,
    input  pix_t [  PPC-1:0] i_dst,
    input  logic [  PPC-1:0] i_apply,
    input  pix_t [  PPC-1:0] i_term,
    input  logic             i_dst_key_en,
    input  logic [KEY_W-1:0] i_dst_key,
    output pix_t [  PPC-1:0] o_dst
);

  localparam int unsigned PRODUCT_W = 2 * COMP_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned SCALED_W = SUM_W - COMP_W;
  localparam logic [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1 << (COMP_W - 1));
  localparam int unsigned COMPS = 4;

  typedef logic [COMPS-1:0][COMP_W-1:0] comps_t;

  comps_t [PPC-1:0]                            a_dst_r;
  comps_t [PPC-1:0]                            a_term_r;
  logic   [PPC-1:0]                            a_keep_r;
  logic   [PPC-1:0][ COMPS-1:0][PRODUCT_W-1:0] a_product_r;

  pix_t   [PPC-1:0]                            b_dst_r;

  comps_t [PPC-1:0]                            dst;
  logic   [PPC-1:0][COMP_W-1:0]                inverse;
  logic   [PPC-1:0]                            key_miss;
  comps_t [PPC-1:0]                            blended;

  // Scale the composition by the inverse alpha
  // The inverse of a 12-bit alpha against 4095 is its complement.
  assign dst = i_dst;

  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      inverse[p] = ~i_term[p].a;
    end
  end

  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      key_miss[p] = i_dst_key_en && ({i_dst[p].c0[COMP_W-1:4], i_dst[p].c1[COMP_W-1:4],
                                      i_dst[p].c2[COMP_W-1:4]} != i_dst_key);
    end
  end

  always_ff @(posedge i_clk) begin
    a_keep_r <= ~i_apply | key_miss;
    for (int p = 0; p < PPC; p++) begin
      a_dst_r[p]  <= dst[p];
      a_term_r[p] <= i_term[p];
      for (int c = 0; c < COMPS; c++) begin
        a_product_r[p][c] <= PRODUCT_W'(dst[p][c]) * PRODUCT_W'(inverse[p]) + ROUND;
      end
    end
  end

  // Add the source term and saturate
  // Rounding the product and adding the term share one carry chain, which is
  // exact because the term has no bits below the rounding point.
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        logic [SCALED_W-1:0] scaled;
        scaled = SCALED_W'((SUM_W'(a_product_r[p][c]) + SUM_W'(a_product_r[p][c] >> COMP_W)
            + SUM_W'({a_term_r[p][c], COMP_W'(0)})) >> COMP_W);
        blended[p][c] = (scaled[SCALED_W-1:COMP_W] != '0) ? COMP_W'(COMP_MAX) : scaled[COMP_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPC; p++) begin
      b_dst_r[p] <= a_keep_r[p] ? a_dst_r[p] : blended[p];
    end
  end

  assign o_dst = b_dst_r;

endmodule
