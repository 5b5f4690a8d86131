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

  // Count each side's edges while the other side's flag waits for it
  // The flags are read across the domains, which only simulation can do.
  logic [1:0] a_wait_r;
  logic [1:0] b_wait_r;

  always_ff @(posedge i_a_clk) begin
    if (!o_a_xrst_n || !b_flag_r) begin
      a_wait_r <= '0;
    end else if (a_wait_r != 2'd3) begin
      a_wait_r <= a_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!o_b_xrst_n || !a_flag_r) begin
      b_wait_r <= '0;
    end else if (b_wait_r != 2'd3) begin
      b_wait_r <= b_wait_r + 1'b1;
    end
  end

  a_held_in_time :
  assert property (@(posedge i_a_clk) disable iff (!i_a_rst_n) a_wait_r <= 2'd2);

  b_held_in_time :
  assert property (@(posedge i_b_clk) disable iff (!i_b_rst_n) b_wait_r <= 2'd2);

  // Hold the other side again after every hold that follows a release
  logic        a_was_live_r;
  logic        b_was_live_r;
  logic [31:0] a_holds_r;
  logic [31:0] b_holds_r;
  logic [31:0] a_mark_r;
  logic [31:0] b_mark_r;
  logic        a_marked_r;
  logic        b_marked_r;

  always_ff @(posedge i_a_clk) begin
    a_was_live_r <= o_a_xrst_n;
    if (!o_a_xrst_n) begin
      a_holds_r <= a_holds_r + 1'b1;
    end
    if (!o_a_xrst_n && a_was_live_r) begin
      a_marked_r <= 1'b1;
      a_mark_r   <= b_holds_r;
    end else if (o_a_xrst_n) begin
      a_marked_r <= 1'b0;
    end
  end

  always_ff @(posedge i_b_clk) begin
    b_was_live_r <= o_b_xrst_n;
    if (!o_b_xrst_n) begin
      b_holds_r <= b_holds_r + 1'b1;
    end
    if (!o_b_xrst_n && b_was_live_r) begin
      b_marked_r <= 1'b1;
      b_mark_r   <= a_holds_r;
    end else if (o_b_xrst_n) begin
      b_marked_r <= 1'b0;
    end
  end

  a_hold_shared :
  assert property (@(posedge i_a_clk) o_a_xrst_n && a_marked_r |-> b_holds_r != a_mark_r);

  b_hold_shared :
  assert property (@(posedge i_b_clk) o_b_xrst_n && b_marked_r |-> a_holds_r != b_mark_r);
`endif

endmodule
