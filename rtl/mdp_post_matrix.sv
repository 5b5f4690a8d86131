// Output color matrix

module mdp_post_matrix
  import mdp_pkg::*;
#(
    parameter  int unsigned IN_FRAC_W = 0,
    parameter  int unsigned LANES     = PPC,
    localparam int unsigned IN_W      = COMP_W + IN_FRAC_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_enable,
    input  csc_cfg_t                              i_csc,
    input  logic     [LANES-1:0][2:0][  IN_W-1:0] i_pix,
    output logic     [LANES-1:0][2:0][COMP_W-1:0] o_pix
);

  localparam int unsigned COMPS = 3;
  localparam int unsigned FRAC_W = CSC_COEF_FRAC_W + IN_FRAC_W;
  localparam int unsigned INPUT_W = IN_W + 2;
  localparam int unsigned PRODUCT_W = CSC_COEF_W + INPUT_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned SHIFTED_W = SUM_W - FRAC_W;
  localparam int unsigned BYPASS_DELAY = 3;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 << (FRAC_W - 1));
  localparam logic signed [SHIFTED_W-1:0] SHIFTED_MAX = SHIFTED_W'(COMP_MAX);

  typedef logic [LANES-1:0][COMPS-1:0][IN_W-1:0] inputs_t;
  typedef logic [LANES-1:0][COMPS-1:0][COMP_W-1:0] pixels_t;

  logic signed [  CSC_COEF_W-1:0] coef        [COMPS] [COMPS];
  logic signed [CSC_OFFSET_W-1:0] in_offset   [COMPS];
  logic signed [CSC_OFFSET_W-1:0] out_offset  [COMPS];
  logic signed [     INPUT_W-1:0] m1_input_r  [LANES] [COMPS];
  logic signed [   PRODUCT_W-1:0] m2_product_r[LANES] [COMPS] [COMPS];
  logic signed [       SUM_W-1:0] m3_sum_r    [LANES] [COMPS];
  logic signed [   SHIFTED_W-1:0] shifted     [LANES] [COMPS];
  inputs_t     [BYPASS_DELAY-1:0] bypass_r;
  pixels_t                        clamp_r;

  // Unpack the matrix
  // Coefficient and offset indices follow the matrix rows and columns, where
  // index 0 is c0. In the pixel vectors c0 sits at index 2.
  always_comb begin
    for (int i = 0; i < COMPS; i++) begin
      in_offset[i]  = i_csc.in_off[i];
      out_offset[i] = i_csc.out_off[i];
      for (int j = 0; j < COMPS; j++) begin
        coef[i][j] = i_csc.coef[i][j];
      end
    end
  end

  // Add the input offsets
  // Inputs with fraction bits take the offsets scaled to match.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      for (int j = 0; j < COMPS; j++) begin
        m1_input_r[p][j] <= $signed({2'b00, i_pix[p][COMPS-1-j]}) +
            (INPUT_W'(in_offset[j]) <<< IN_FRAC_W);
      end
    end
  end

  // Multiply by the coefficients
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < COMPS; i++) begin
        for (int j = 0; j < COMPS; j++) begin
          m2_product_r[p][i][j] <= PRODUCT_W'(coef[i][j]) * PRODUCT_W'(m1_input_r[p][j]);
        end
      end
    end
  end

  // Sum each row with the rounding and the output offset
  // The output offset is added above the shift, which equals adding it after
  // the shift because its low bits are zero.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < COMPS; i++) begin
        m3_sum_r[p][i] <= SUM_W'(m2_product_r[p][i][0]) + SUM_W'(m2_product_r[p][i][1])
            + SUM_W'(m2_product_r[p][i][2])
            + $signed({(SUM_W - FRAC_W)'(out_offset[i]), FRAC_W'(0)}) + ROUND;
      end
    end
  end

  // Clamp to the component range
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < COMPS; i++) begin
        shifted[p][i] = SHIFTED_W'(m3_sum_r[p][i] >>> FRAC_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bypass_r[0] <= i_pix;
    for (int step = 1; step < BYPASS_DELAY; step++) begin
      bypass_r[step] <= bypass_r[step-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LANES; p++) begin
      for (int i = 0; i < COMPS; i++) begin
        if (!i_enable) begin
          clamp_r[p][COMPS-1-i] <= bypass_r[BYPASS_DELAY-1][p][COMPS-1-i][IN_W-1:IN_FRAC_W];
        end else if (shifted[p][i] < 0) begin
          clamp_r[p][COMPS-1-i] <= '0;
        end else if (shifted[p][i] > SHIFTED_MAX) begin
          clamp_r[p][COMPS-1-i] <= COMP_W'(COMP_MAX);
        end else begin
          clamp_r[p][COMPS-1-i] <= shifted[p][i][COMP_W-1:0];
        end
      end
    end
  end

  assign o_pix = clamp_r;

endmodule
