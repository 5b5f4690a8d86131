// Scaler index clamp

module mdp_scale_clamp
  import mdp_pkg::*;
#(
    parameter int unsigned INDEX_W = PHASE_W + 5 - STEP_FRAC_W
) (
    input  logic signed [INDEX_W-1:0] i_index,
    input  logic        [COORD_W-1:0] i_last,
    output logic        [COORD_W-1:0] o_index
);

  always_comb begin
    if (i_index < 0) begin
      o_index = '0;
    end else if (i_index > $signed(INDEX_W'(i_last))) begin
      o_index = i_last;
    end else begin
      o_index = COORD_W'(i_index);
    end
  end

endmodule
