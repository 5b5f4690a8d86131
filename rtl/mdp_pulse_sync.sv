// Pulse crossing with request and acknowledge

module mdp_pulse_sync (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    // Data sent with a pulse must stay stable while o_src_busy is high, and the
    // destination samples it in the cycle of o_dst_pulse.
    input  logic i_src_pulse,
    output logic o_src_busy,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_dst_pulse
);

  logic src_xrst_n;
  logic dst_xrst_n;
  logic src_req_r;
  logic src_ack;
  logic dst_req;
  logic dst_req_seen_r;

  // Hold both sides while either is reset
  mdp_reset_sync u_reset_sync (
      .i_a_clk   (i_src_clk),
      .i_a_rst_n (i_src_rst_n),
      .i_b_clk   (i_dst_clk),
      .i_b_rst_n (i_dst_rst_n),
      .o_a_xrst_n(src_xrst_n),
      .o_b_xrst_n(dst_xrst_n)
  );

  // Raise the request until it is acknowledged
  // A four-phase request is used instead of a toggle. A reset only ever lowers
  // the request and only a rising request makes a pulse, so no reset is taken
  // as a pulse in whatever order the synchronizers resolve.
  always_ff @(posedge i_src_clk) begin
    if (!src_xrst_n) begin
      src_req_r <= 1'b0;
    end else if (i_src_pulse && !o_src_busy) begin
      src_req_r <= 1'b1;
    end else if (src_ack) begin
      src_req_r <= 1'b0;
    end
  end

  assign o_src_busy = !src_xrst_n || src_req_r || src_ack;

  // Pulse on a rising request
  mdp_sync u_dst_req (
      .i_clk  (i_dst_clk),
      .i_rst_n(dst_xrst_n),
      .i_d    (src_req_r),
      .o_q    (dst_req)
  );

  always_ff @(posedge i_dst_clk) begin
    if (!dst_xrst_n) begin
      dst_req_seen_r <= 1'b0;
    end else begin
      dst_req_seen_r <= dst_req;
    end
  end

  assign o_dst_pulse = dst_xrst_n && dst_req && !dst_req_seen_r;

  // Return the request level as acknowledge
  mdp_sync u_src_ack (
      .i_clk  (i_src_clk),
      .i_rst_n(src_xrst_n),
      .i_d    (dst_req_seen_r),
      .o_q    (src_ack)
  );

  src_pulse_not_busy :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_src_pulse |-> !o_src_busy);

  dst_pulse_single :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_pulse |=> !o_dst_pulse);

`ifndef SYNTHESIS
  // Time the request at the destination and remember that it was seen
  // The source request is read directly in the destination domain, which
  // only simulation can do.
  logic [1:0] dst_wait_r;
  logic       dst_asked_r;
  logic       src_sent_r;

  always_ff @(posedge i_dst_clk) begin
    if (!dst_xrst_n || dst_req_seen_r || !src_req_r) begin
      dst_wait_r <= '0;
    end else if (dst_wait_r != 2'd3) begin
      dst_wait_r <= dst_wait_r + 1'b1;
    end
    if (!dst_xrst_n || o_dst_pulse) begin
      dst_asked_r <= 1'b0;
    end else if (src_req_r) begin
      dst_asked_r <= 1'b1;
    end
  end

  // Remember a sent pulse until the source sees it delivered
  always_ff @(posedge i_src_clk) begin
    if (!src_xrst_n || src_ack) begin
      src_sent_r <= 1'b0;
    end else if (i_src_pulse && !o_src_busy) begin
      src_sent_r <= 1'b1;
    end
  end

  dst_pulse_in_time :
  assert property (@(posedge i_dst_clk) disable iff (!dst_xrst_n)
      dst_wait_r == 2'd2 |-> o_dst_pulse);

  dst_pulse_was_sent :
  assert property (@(posedge i_dst_clk) disable iff (!dst_xrst_n) o_dst_pulse |-> dst_asked_r);

  src_previous_delivered :
  assert property (@(posedge i_src_clk) disable iff (!src_xrst_n)
      i_src_pulse && !o_src_busy |-> !src_sent_r);
`endif

endmodule
