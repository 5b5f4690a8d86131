// Held word crossing delivery

module formal_word_sync #(
    parameter int unsigned WIDTH     = 4,
    parameter int unsigned BOUND     = 4,
    parameter bit          ANY_RESET = 1'b1
) (
    input logic             i_gclk,
    input logic             i_src_clk,
    input logic             i_src_rst_n,
    input logic             i_src_send,
    input logic [WIDTH-1:0] i_src_word,
    input logic             i_tag,
    input logic             i_dst_clk,
    input logic             i_dst_rst_n,
    // Each side's hold, tied to the crossing's own by the proof script
    input logic             i_src_live,
    input logic             i_dst_live
);

  logic             o_src_busy;
  logic             o_dst_valid;
  logic [WIDTH-1:0] o_dst_word;

  // Previous step of every clock and sampled signal
  logic             src_clk_r = 1'b1;
  logic             dst_clk_r = 1'b1;
  logic             src_send_r;
  logic [WIDTH-1:0] src_word_r;
  logic             src_tag_r;
  logic             src_busy_r;
  logic             src_rst_n_r;
  logic             dst_valid_r;
  logic             dst_rst_n_r;
  logic [WIDTH-1:0] dst_word_r;
  logic             src_live_r;
  logic             dst_live_r;
  logic             src_edge;
  logic             dst_edge;
  logic             sent;
  logic             delivered;

  // Delivery state
  logic             src_ready_r = 1'b0;
  logic             dst_ready_r = 1'b0;
  logic             ready;
  logic             src_hold;
  logic             dst_hold;
  logic [      1:0] credit_r;
  logic             firm_r;
  logic             tag_used_r;
  logic             tag_out_r;
  logic [WIDTH-1:0] tag_word_r;
  logic             clean_r;
  logic [      2:0] wait_r;

  // The proof script reads the crossing with the same WIDTH
  mdp_word_sync u_word_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_send (i_src_send),
      .i_src_word (i_src_word),
      .o_src_busy (o_src_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_valid(o_dst_valid),
      .o_dst_word (o_dst_word)
  );

  // Sample each domain at its rising edges
  always_ff @(posedge i_gclk) begin
    src_clk_r   <= i_src_clk;
    dst_clk_r   <= i_dst_clk;
    src_send_r  <= i_src_send;
    src_word_r  <= i_src_word;
    src_tag_r   <= i_tag;
    src_busy_r  <= o_src_busy;
    src_rst_n_r <= i_src_rst_n;
    dst_valid_r <= o_dst_valid;
    dst_word_r  <= o_dst_word;
    dst_rst_n_r <= i_dst_rst_n;
    src_live_r  <= i_src_live;
    dst_live_r  <= i_dst_live;
  end

  assign src_edge = i_src_clk && !src_clk_r;
  assign dst_edge = i_dst_clk && !dst_clk_r;
  assign sent = src_edge && src_send_r && !src_busy_r && src_rst_n_r;
  assign delivered = dst_edge && dst_valid_r;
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

  // Send only when the source is idle
  always_comb begin
    assume (!(i_src_send && o_src_busy));
  end

  // Count the words that may still arrive
  // A hold of the destination clears its synchronizers, and the source
  // request is cleared before that hold ends unless the source has not been
  // held since its word was sent. Only that one word can arrive after the hold.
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

  // Follow one tagged word of free value until it is delivered or lost
  always_ff @(posedge i_gclk) begin
    if (!ready) begin
      tag_used_r <= 1'b0;
      tag_out_r  <= 1'b0;
    end else if (sent && src_tag_r && !tag_used_r) begin
      tag_used_r <= 1'b1;
      tag_out_r  <= 1'b1;
      tag_word_r <= src_word_r;
    end else if (delivered || sent || (dst_hold && !firm_r)) begin
      tag_out_r <= 1'b0;
    end
  end

  // Time a word sent with nothing else pending, until a hold of either side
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

  // A word only for a sent one, once, in order, with its value, and within the bound
  always_comb begin
    if (ready) begin
      word_was_sent : assert (!delivered || credit_r != '0);
      sent_alone : assert (!sent || credit_r == '0);
      tag_value : assert (!delivered || !tag_out_r || dst_word_r == tag_word_r);
      delivered_in_time : assert (!clean_r || 32'(wait_r) < BOUND);
    end
  end

endmodule
