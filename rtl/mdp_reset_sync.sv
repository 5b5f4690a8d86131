// Reset bridge between two clock domains

module mdp_reset_sync (
    input  logic i_a_clk,
    input  logic i_a_rst_n,
    input  logic i_b_clk,
    input  logic i_b_rst_n,
    output logic o_a_xrst_n,
    output logic o_b_xrst_n
);

  // Two synchronizer stages and the stored last tick refill after a reset
  localparam logic [1:0] SETTLE = 2'd3;
  localparam logic [1:0] CHANGES = 2'd3;

  logic       a_held;
  logic       a_busy_r;
  logic [1:0] a_settle_r;
  logic [1:0] a_count_r;
  logic       a_last_r;
  logic       a_tick_r;
  logic       a_tick_echo;
  logic       a_busy_echo;
  logic       a_sees_b_busy;
  logic       a_sees_b_tick;
  logic       b_held;
  logic       b_busy_r;
  logic [1:0] b_settle_r;
  logic [1:0] b_count_r;
  logic       b_last_r;
  logic       b_tick_r;
  logic       b_tick_echo;
  logic       b_busy_echo;
  logic       b_sees_a_busy;
  logic       b_sees_a_tick;

  // Hold each side while either side is busy with a reset
  // A side that was reset also waits until the other side no longer sees its
  // busy flag, so that the other side is always released first.
  assign o_a_xrst_n = i_a_rst_n && !a_busy_r && !a_busy_echo && !a_sees_b_busy;
  assign o_b_xrst_n = i_b_rst_n && !b_busy_r && !b_busy_echo && !b_sees_a_busy;
  assign a_held = !o_a_xrst_n;
  assign b_held = !o_b_xrst_n;

  // Toggle a tick once per round trip while held
  // The other side counts these ticks as proof that this side has been held
  // since its reset. Waiting for the echo keeps every value long enough for
  // the other side to sample it, whatever the clock ratio.
  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_tick_r <= 1'b0;
    end else if (a_held && a_tick_echo == a_tick_r) begin
      a_tick_r <= !a_tick_r;
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_tick_r <= 1'b0;
    end else if (b_held && b_tick_echo == b_tick_r) begin
      b_tick_r <= !b_tick_r;
    end
  end

  // Stay busy from a reset until the other side has ticked three times
  // Only ticks sampled after the own synchronizers have refilled are counted,
  // because every such change was made at a held edge of the other side after
  // this reset. A request echoed back could instead be an echo from before
  // the reset. The third tick also lies after any short release that the
  // other side may show while its copy of the busy flag catches up.
  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_busy_r   <= 1'b1;
      a_settle_r <= SETTLE;
      a_count_r  <= '0;
    end else begin
      if (a_settle_r != '0) begin
        a_settle_r <= a_settle_r - 1'b1;
      end else if (a_sees_b_tick != a_last_r && a_count_r != CHANGES) begin
        a_count_r <= a_count_r + 1'b1;
      end
      if (a_count_r == CHANGES) begin
        a_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_last_r <= 1'b0;
    end else begin
      a_last_r <= a_sees_b_tick;
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_busy_r   <= 1'b1;
      b_settle_r <= SETTLE;
      b_count_r  <= '0;
    end else begin
      if (b_settle_r != '0) begin
        b_settle_r <= b_settle_r - 1'b1;
      end else if (b_sees_a_tick != b_last_r && b_count_r != CHANGES) begin
        b_count_r <= b_count_r + 1'b1;
      end
      if (b_count_r == CHANGES) begin
        b_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_last_r <= 1'b0;
    end else begin
      b_last_r <= b_sees_a_tick;
    end
  end

  // Carry busy flags and ticks across and echo both back
  // The busy synchronizers reset to 1, so a side is held while its copies
  // refill.
  mdp_sync #(
      .RESET_VALUE(1'b1)
  ) u_a_sees_b_busy (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_busy_r),
      .o_q    (a_sees_b_busy)
  );

  mdp_sync #(
      .RESET_VALUE(1'b1)
  ) u_a_busy_echo (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_sees_a_busy),
      .o_q    (a_busy_echo)
  );

  mdp_sync u_a_sees_b_tick (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_tick_r),
      .o_q    (a_sees_b_tick)
  );

  mdp_sync u_a_tick_echo (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .i_d    (b_sees_a_tick),
      .o_q    (a_tick_echo)
  );

  mdp_sync #(
      .RESET_VALUE(1'b1)
  ) u_b_sees_a_busy (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_busy_r),
      .o_q    (b_sees_a_busy)
  );

  mdp_sync #(
      .RESET_VALUE(1'b1)
  ) u_b_busy_echo (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_sees_b_busy),
      .o_q    (b_busy_echo)
  );

  mdp_sync u_b_sees_a_tick (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_tick_r),
      .o_q    (b_sees_a_tick)
  );

  mdp_sync u_b_tick_echo (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .i_d    (a_sees_b_tick),
      .o_q    (b_tick_echo)
  );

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

  a_tick_waits_echo :
  assert property (@(posedge i_a_clk) disable iff (!i_a_rst_n) a_tick_echo != a_tick_r |=> $stable(
      a_tick_r
  ));

  b_tick_waits_echo :
  assert property (@(posedge i_b_clk) disable iff (!i_b_rst_n) b_tick_echo != b_tick_r |=> $stable(
      b_tick_r
  ));

  a_busy_until_counted :
  assert property (@(posedge i_a_clk) disable iff (!i_a_rst_n)
      a_busy_r && a_count_r != CHANGES |=> a_busy_r);

  b_busy_until_counted :
  assert property (@(posedge i_b_clk) disable iff (!i_b_rst_n)
      b_busy_r && b_count_r != CHANGES |=> b_busy_r);

  a_released_after_b_held :
  assert property (@(posedge i_a_clk) o_a_xrst_n |-> !a_owed_r);

  b_released_after_a_held :
  assert property (@(posedge i_b_clk) o_b_xrst_n |-> !b_owed_r);
`endif

endmodule
