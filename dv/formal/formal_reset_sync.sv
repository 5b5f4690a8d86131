// Reset bridge holds

module formal_reset_sync #(
    parameter int unsigned BOUND = 3
) (
    input logic i_gclk,
    input logic i_a_clk,
    input logic i_a_rst_n,
    input logic i_b_clk,
    input logic i_b_rst_n
);

  logic       o_a_xrst_n;
  logic       o_b_xrst_n;

  // Previous step of each clock and sampled signal
  logic       a_clk_r = 1'b1;
  logic       b_clk_r = 1'b1;
  logic       a_rst_n_r;
  logic       b_rst_n_r;
  logic       a_live_r;
  logic       b_live_r;
  logic       a_edge;
  logic       b_edge;

  // Hold tracking
  logic       a_ready_r = 1'b0;
  logic       b_ready_r = 1'b0;
  logic       ready;
  logic       a_reset;
  logic       b_reset;
  logic       a_held;
  logic       b_held;
  logic       a_was_live_r;
  logic       b_was_live_r;
  logic       a_reset_owed_r;
  logic       b_reset_owed_r;
  logic       a_hold_owed_r;
  logic       b_hold_owed_r;
  logic [2:0] a_wait_r;
  logic [2:0] b_wait_r;

  mdp_reset_sync u_reset_sync (
      .i_a_clk   (i_a_clk),
      .i_a_rst_n (i_a_rst_n),
      .i_b_clk   (i_b_clk),
      .i_b_rst_n (i_b_rst_n),
      .o_a_xrst_n(o_a_xrst_n),
      .o_b_xrst_n(o_b_xrst_n)
  );

  // Sample each domain at its rising edges
  always_ff @(posedge i_gclk) begin
    a_clk_r   <= i_a_clk;
    b_clk_r   <= i_b_clk;
    a_rst_n_r <= i_a_rst_n;
    b_rst_n_r <= i_b_rst_n;
    a_live_r  <= o_a_xrst_n;
    b_live_r  <= o_b_xrst_n;
  end

  assign a_edge  = i_a_clk && !a_clk_r;
  assign b_edge  = i_b_clk && !b_clk_r;
  assign a_reset = a_edge && !a_rst_n_r;
  assign b_reset = b_edge && !b_rst_n_r;
  assign a_held  = a_edge && !a_live_r;
  assign b_held  = b_edge && !b_live_r;

  // Start with both domains reset
  always_ff @(posedge i_gclk) begin
    if (a_reset) begin
      a_ready_r <= 1'b1;
    end
    if (b_reset) begin
      b_ready_r <= 1'b1;
    end
  end

  assign ready = a_ready_r && b_ready_r;

  always_comb begin
    if (!ready) begin
      assume (!i_a_rst_n && !i_b_rst_n);
    end
  end

  // Owe the other side a hold after each reset and after each hold that
  // follows a release
  always_ff @(posedge i_gclk) begin
    if (!ready) begin
      a_was_live_r   <= 1'b0;
      b_was_live_r   <= 1'b0;
      a_reset_owed_r <= 1'b0;
      b_reset_owed_r <= 1'b0;
      a_hold_owed_r  <= 1'b0;
      b_hold_owed_r  <= 1'b0;
      a_wait_r       <= '0;
      b_wait_r       <= '0;
    end else begin
      if (a_edge) begin
        a_was_live_r <= a_live_r;
      end
      if (b_edge) begin
        b_was_live_r <= b_live_r;
      end

      if (a_reset) begin
        a_reset_owed_r <= 1'b1;
        a_wait_r       <= '0;
      end else if (b_held) begin
        a_reset_owed_r <= 1'b0;
      end else if (a_reset_owed_r && b_edge && a_wait_r != 3'd7) begin
        a_wait_r <= a_wait_r + 1'b1;
      end
      if (b_reset) begin
        b_reset_owed_r <= 1'b1;
        b_wait_r       <= '0;
      end else if (a_held) begin
        b_reset_owed_r <= 1'b0;
      end else if (b_reset_owed_r && a_edge && b_wait_r != 3'd7) begin
        b_wait_r <= b_wait_r + 1'b1;
      end

      if (a_held && a_was_live_r) begin
        a_hold_owed_r <= 1'b1;
      end else if (b_held) begin
        a_hold_owed_r <= 1'b0;
      end
      if (b_held && b_was_live_r) begin
        b_hold_owed_r <= 1'b1;
      end else if (a_held) begin
        b_hold_owed_r <= 1'b0;
      end
    end
  end

  // A reset is seen by the other side within the bound, before release
  always_comb begin
    if (ready) begin
      a_reset_reaches_b : assert (!a_reset_owed_r || 32'(a_wait_r) < BOUND);
      b_reset_reaches_a : assert (!b_reset_owed_r || 32'(b_wait_r) < BOUND);
      a_released_after_b_held : assert (!(a_edge && a_live_r) || !a_reset_owed_r);
      b_released_after_a_held : assert (!(b_edge && b_live_r) || !b_reset_owed_r);
    end
  end

  // Both sides are held together
  always_comb begin
    if (ready) begin
      a_hold_shared : assert (!(a_edge && a_live_r) || !a_hold_owed_r);
      b_hold_shared : assert (!(b_edge && b_live_r) || !b_hold_owed_r);
    end
  end

endmodule
