// Scaler filter lane

module mdp_scale_fir
  import mdp_pkg::*;
#(
    parameter  int unsigned TAPS          = 4,
    parameter  int unsigned SAMPLE_W      = COMP_W,
    parameter  bit          SAMPLE_SIGNED = 1'b0,
    parameter  int unsigned SHIFT         = 6,
    parameter  int unsigned OUT_W         = 14,
    parameter  bit          CLAMP         = 1'b1,
    localparam int unsigned LEVELS        = $clog2(TAPS)
) (
    input  logic                                      i_clk,
    input  logic        [ TAPS-1:0][    SAMPLE_W-1:0] i_sample,
    input  logic signed [ TAPS-1:0][SCALE_COEF_W-1:0] i_coef,
    output logic        [OUT_W-1:0]                   o_result
);

  localparam int unsigned PRODUCT_W = SAMPLE_W + SCALE_COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + LEVELS;

  // Only a clamped result keeps a bit for the rounding carry. The unsigned
  // samples of an unclamped lane keep its sum too far from full scale to carry.
  localparam int unsigned SHIFTED_W = CLAMP ? SUM_W - SHIFT + 1 : OUT_W;

  logic [TAPS-1:0][SAMPLE_W-1:0] sample_r;
  logic signed [SAMPLE_W:0] sample_ext[TAPS];
  logic signed [TAPS-1:0][SCALE_COEF_W-1:0] coef_r;
  logic signed [SUM_W-1:0] sum_r[LEVELS+1][TAPS];
  logic signed [SHIFTED_W-1:0] rounded;
  logic [OUT_W-1:0] result_r;

  // Register the inputs
  // Every lane keeps its own coefficients, since one register for all lanes
  // would drive hundreds of multiplier inputs.
  always_ff @(posedge i_clk) begin
    sample_r <= i_sample;
    coef_r   <= i_coef;
  end

  // Extend each sample by its sign bit, or by zero when unsigned
  for (genvar t = 0; t < TAPS; t++) begin : g_extend
    assign sample_ext[t] = {SAMPLE_SIGNED && sample_r[t][SAMPLE_W-1], sample_r[t]};
  end

  // Multiply by the signed coefficients
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAPS; t++) begin
      sum_r[0][t] <= SUM_W'(sample_ext[t] * $signed(coef_r[t]));
    end
  end

  // Add pairs, one tree level per stage
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = (TAPS + (1 << (level - 1)) - 1) >> (level - 1);
    always_ff @(posedge i_clk) begin
      for (int t = 0; t < (INPUTS + 1) / 2; t++) begin
        if (2 * t + 1 < INPUTS) begin
          sum_r[level][t] <= sum_r[level-1][2*t] + sum_r[level-1][2*t+1];
        end else begin
          sum_r[level][t] <= sum_r[level-1][2*t];
        end
      end
    end
  end

  // Round half up
  assign rounded = SHIFTED_W'(sum_r[LEVELS][0] >>> SHIFT) + SHIFTED_W'(sum_r[LEVELS][0][SHIFT-1]);

  // Clamp to 0 to 2^OUT_W - 1, or pass the signed result
  if (CLAMP) begin : g_clamp
    localparam logic signed [SHIFTED_W-1:0] SHIFTED_MAX = SHIFTED_W'((1 << OUT_W) - 1);

    always_ff @(posedge i_clk) begin
      if (rounded < 0) begin
        result_r <= '0;
      end else if (rounded > SHIFTED_MAX) begin
        result_r <= '1;
      end else begin
        result_r <= OUT_W'(rounded);
      end
    end
  end else begin : g_signed_result
    always_ff @(posedge i_clk) begin
      result_r <= rounded;
    end
  end

  assign o_result = result_r;

  if (!CLAMP && (SAMPLE_SIGNED || OUT_W < SUM_W - SHIFT)) begin : g_width_check
    $error(
        "mdp_scale_fir: an unclamped lane needs unsigned samples and OUT_W of at least %0d",
        SUM_W - SHIFT
    );
  end

endmodule
