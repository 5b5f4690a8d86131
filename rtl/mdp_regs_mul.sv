// Sequential radix-4 multiplier

module mdp_regs_mul #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 19,
    localparam int unsigned P_W = A_W + B_W,
    localparam int unsigned STEPS = A_W / 2,
    localparam int unsigned STEP_CNT_W = $clog2(STEPS + 1)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_load,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic           o_busy,
    output logic [P_W-1:0] o_product
);

  logic [       B_W+1:0] b1_r;
  logic [       B_W+1:0] b2_r;
  logic [       B_W+1:0] b3_r;
  logic [       B_W-1:0] high_r;
  logic [       A_W-1:0] low_r;
  logic [STEP_CNT_W-1:0] steps_r;
  logic [       B_W+1:0] addend;
  logic [       B_W+1:0] sum;

  // Add one radix-4 digit
  // The high part stays below B, so high + 3B fits in B_W + 2 bits.
  always_comb begin
    case (low_r[1:0])
      2'd0: addend = '0;
      2'd1: addend = b1_r;
      2'd2: addend = b2_r;
      default: addend = b3_r;
    endcase
    sum = {2'b00, high_r} + addend;
  end

  // Count steps
  // A load restarts the product at any time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else if (i_load) begin
      steps_r <= STEP_CNT_W'(STEPS);
    end else if (steps_r != '0) begin
      steps_r <= steps_r - 1'b1;
    end
  end

  // Shift the product right two bits a step
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      b1_r   <= {2'b00, i_b};
      b2_r   <= {1'b0, i_b, 1'b0};
      b3_r   <= {2'b00, i_b} + {1'b0, i_b, 1'b0};
      high_r <= '0;
      low_r  <= i_a;
    end else if (steps_r != '0) begin
      high_r <= sum[B_W+1:2];
      low_r  <= {sum[1:0], low_r[A_W-1:2]};
    end
  end

  assign o_busy = steps_r != '0;
  assign o_product = {high_r, low_r};

  if ((A_W % 2) != 0) begin : g_width_check
    $error("mdp_regs_mul needs an even A_W");
  end

  mul_steps_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> steps_r == STEP_CNT_W'(STEPS));

  mul_high_below_multiplicand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && (b1_r != '0) |-> {2'b00, high_r} < b1_r);

endmodule
