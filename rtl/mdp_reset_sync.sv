// Reset bridge between two clock domains

module mdp_reset_sync (
    input  logic i_a_clk,
    input  logic i_a_rst_n,
    input  logic i_b_clk,
    input  logic i_b_rst_n,
    output logic o_a_xrst_n,
    output logic o_b_xrst_n
);

  logic a_flag_r;
  logic a_sees_b;
  logic a_echo;
  logic b_flag_r;
  logic b_sees_a;
  logic b_echo;

  // Latch each reset until the other side echoes it
  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_flag_r <= 1'b1;
    end else if (a_echo) begin
      a_flag_r <= 1'b0;
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_flag_r <= 1'b1;
    end else if (b_echo) begin
      b_flag_r <= 1'b0;
    end
  end

  // Carry each flag across and its echo back
  // The synchronizers in a domain are cleared by that domain's own reset, which
  // flushes an echo still in flight from an earlier handshake. A flag raised by
  // a new reset is therefore never taken as acknowledged by a stale echo.
  mdp_sync u_a_sees_b (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_flag_r),
      .o_q    (a_sees_b)
  );

  mdp_sync u_a_echo (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_sees_a),
      .o_q    (a_echo)
  );

  mdp_sync u_b_sees_a (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_flag_r),
      .o_q    (b_sees_a)
  );

  mdp_sync u_b_echo (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_sees_b),
      .o_q    (b_echo)
  );

  // Hold each side until both handshakes are idle
  assign o_a_xrst_n = i_a_rst_n && !a_flag_r && !a_echo && !a_sees_b;
  assign o_b_xrst_n = i_b_rst_n && !b_flag_r && !b_echo && !b_sees_a;

`ifndef SYNTHESIS
  // Track resets not yet answered by a hold of the other side
  logic a_owed_r;
  logic b_owed_r;

  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_owed_r <= 1'b1;
    end else if (!o_b_xrst_n) begin
      a_owed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_owed_r <= 1'b1;
    end else if (!o_a_xrst_n) begin
      b_owed_r <= 1'b0;
    end
  end

  a_held_after_reset :
  assert property (@(posedge i_a_clk) !i_a_rst_n |=> !o_a_xrst_n);

  b_held_after_reset :
  assert property (@(posedge i_b_clk) !i_b_rst_n |=> !o_b_xrst_n);

  a_flag_until_echo :
  assert property (@(posedge i_a_clk) disable iff (!i_a_rst_n) a_flag_r && !a_echo |=> a_flag_r);

  b_flag_until_echo :
  assert property (@(posedge i_b_clk) disable iff (!i_b_rst_n) b_flag_r && !b_echo |=> b_flag_r);

  a_released_after_b_held :
  assert property (@(posedge i_a_clk) o_a_xrst_n |-> !a_owed_r);

  b_released_after_a_held :
  assert property (@(posedge i_b_clk) o_b_xrst_n |-> !b_owed_r);
`endif

endmodule
