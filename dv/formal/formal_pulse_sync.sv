// Pulse crossing delivery

module formal_pulse_sync #(
    parameter int unsigned BOUND     = 3,
    parameter bit          ANY_RESET = 1'b1,
    parameter bit          TIMER     = 1'b0
) (
    input logic i_gclk,
    input logic i_src_clk,
    input logic i_src_rst_n,
    input logic i_src_pulse,
    input logic i_dst_clk,
    input logic i_dst_rst_n,
    // Each side's hold, tied to the crossing's own by the proof script
    input logic i_src_live,
    input logic i_dst_live,
    // Delivery timer of the crossing's simulation checks, with the levels it reads
    input logic [1:0] i_dst_wait,
    input logic i_dst_seen,
    input logic i_src_req
);

  logic       o_src_busy;
  logic       o_dst_pulse;

  // Previous step of every clock and sampled signal
  logic       src_clk_r = 1'b1;
  logic       dst_clk_r = 1'b1;
  logic       src_pulse_r;
  logic       src_busy_r;
  logic       src_rst_n_r;
  logic       dst_pulse_r;
  logic       dst_rst_n_r;
  logic       src_live_r;
  logic       dst_live_r;
  logic       src_edge;
  logic       dst_edge;
  logic       sent;
  logic       delivered;

  // Delivery state
  logic       src_ready_r = 1'b0;
  logic       dst_ready_r = 1'b0;
  logic       ready;
  logic       src_hold;
  logic       dst_hold;
  logic [1:0] credit_r;
  logic       firm_r;
  logic       clean_r;
  logic [2:0] wait_r;
  logic [1:0] dst_wait_r;
  logic       dst_seen_r;
  logic       src_req_r;

  mdp_pulse_sync u_pulse_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_pulse(i_src_pulse),
      .o_src_busy (o_src_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_pulse(o_dst_pulse)
  );

  // Sample each domain at its rising edges
  always_ff @(posedge i_gclk) begin
    src_clk_r   <= i_src_clk;
    dst_clk_r   <= i_dst_clk;
    src_pulse_r <= i_src_pulse;
    src_busy_r  <= o_src_busy;
    src_rst_n_r <= i_src_rst_n;
    dst_pulse_r <= o_dst_pulse;
    dst_rst_n_r <= i_dst_rst_n;
    src_live_r  <= i_src_live;
    dst_live_r  <= i_dst_live;
    dst_wait_r  <= i_dst_wait;
    dst_seen_r  <= i_dst_seen;
    src_req_r   <= i_src_req;
  end

  assign src_edge = i_src_clk && !src_clk_r;
  assign dst_edge = i_dst_clk && !dst_clk_r;
  assign sent = src_edge && src_pulse_r && !src_busy_r && src_rst_n_r;
  assign delivered = dst_edge && dst_pulse_r;
  assign src_hold = src_edge && !src_live_r;
  assign dst_hold = dst_edge && !dst_live_r;

  // Start with both sides reset
  always_ff @(posedge i_gclk) begin
    if (src_edge && !src_rst_n_r) begin
      src_ready_r <= 1'b1;
    end
    if (dst_edge && !dst_rst_n_r) begin
      dst_ready_r <= 1'b1;
    end
  end

  assign ready = src_ready_r && dst_ready_r;

  always_comb begin
    if (!ready) begin
      assume (!i_src_rst_n && !i_dst_rst_n);
    end else if (!ANY_RESET) begin
      assume (i_src_rst_n && i_dst_rst_n);
    end
  end

  // Pulse only when the source is idle
  always_comb begin
    assume (!(i_src_pulse && o_src_busy));
  end

  // Count the pulses that may still arrive
  // A hold of the destination clears its synchronizers, and the source
  // request is cleared before that hold ends unless the source has not been
  // held since its pulse. Only that one pulse can arrive after the hold.
  always_ff @(posedge i_gclk) begin
    if (!ready) begin
      credit_r <= '0;
      firm_r   <= 1'b0;
    end else begin
      if (dst_hold) begin
        credit_r <= 2'(firm_r) + 2'(sent);
      end else if (delivered) begin
        credit_r <= credit_r - 1'b1 + 2'(sent);
      end else if (sent && credit_r != 2'd3) begin
        credit_r <= credit_r + 1'b1;
      end
      if (sent) begin
        firm_r <= 1'b1;
      end else if (src_hold || (delivered && credit_r == 2'd1)) begin
        firm_r <= 1'b0;
      end
    end
  end

  // Time a pulse sent with nothing else pending, until a hold of either side
  always_ff @(posedge i_gclk) begin
    if (!ready) begin
      clean_r <= 1'b0;
      wait_r  <= '0;
    end else if (sent) begin
      clean_r <= credit_r == '0 && !src_hold && !dst_hold;
      wait_r  <= '0;
    end else if (delivered || src_hold || dst_hold) begin
      clean_r <= 1'b0;
    end else if (clean_r && dst_edge && wait_r != 3'd7) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // A pulse only for a sent one, once, and within the bound
  always_comb begin
    if (ready) begin
      pulse_was_sent : assert (!delivered || credit_r != '0);
      previous_delivered : assert (!sent || !clean_r);
      delivered_in_time : assert (!clean_r || 32'(wait_r) < BOUND);
    end
  end

  // Never find the timer at 3 with the request still unseen
  // That edge would take the timer's hold branch, which only a late delivery reaches.
  always_comb begin
    if (TIMER) begin
      timer_short : assert (!(dst_edge && dst_live_r && !dst_seen_r && src_req_r && dst_wait_r == 2'd3));
    end
  end

endmodule
