// Held word crossing

module mdp_word_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_send,
    input  logic [WIDTH-1:0] i_src_word,
    output logic             o_src_busy,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_word
);

  logic             src_load;
  logic [WIDTH-1:0] src_word_r;
  logic             dst_take;
  logic             dst_valid_r;
  logic [WIDTH-1:0] dst_word_r;

  // Load the word only while the crossing is idle
  // The held word has no reset, so a source reset during a transfer never
  // changes it while the destination may still sample it.
  assign src_load = i_src_send && !o_src_busy;

  always_ff @(posedge i_src_clk) begin
    if (src_load) begin
      src_word_r <= i_src_word;
    end
  end

  // Send the request with the pulse crossing
  mdp_pulse_sync u_pulse (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_pulse(src_load),
      .o_src_busy (o_src_busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_pulse(dst_take)
  );

  // Capture the held word on the pulse
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_valid_r <= 1'b0;
      dst_word_r  <= RESET_VALUE;
    end else begin
      dst_valid_r <= dst_take;
      if (dst_take) begin
        dst_word_r <= src_word_r;
      end
    end
  end

  assign o_dst_valid = dst_valid_r;
  assign o_dst_word  = dst_word_r;

  word_send_not_busy :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_src_send |-> !o_src_busy);

  word_held_while_busy :
  assert property (@(posedge i_src_clk) o_src_busy |=> $stable(src_word_r));

  word_changes_at_capture :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) !dst_take |=> $stable(
      dst_word_r
  ));

  word_valid_after_capture :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) dst_take |=> o_dst_valid);

`ifndef SYNTHESIS
  // Mark each word with a parity and keep its value as sent
  // The destination reads the source's marks directly, which only simulation
  // can do. Every reset holds both sides together for at least one edge of
  // each, and the destination takes the source's mark then, because a word
  // sent before that cannot arrive after it.
  localparam int unsigned BOUND = 4;

  logic             src_parity_r;
  logic [WIDTH-1:0] src_sent_r;
  logic             src_open_r;
  logic             dst_parity_r;
  logic [      2:0] dst_wait_r;
  logic             dst_got_r;

  always_ff @(posedge i_src_clk) begin
    if (src_load) begin
      src_sent_r   <= i_src_word;
      src_parity_r <= !src_parity_r;
    end
    if (!u_pulse.src_xrst_n) begin
      src_open_r <= 1'b0;
    end else if (src_load) begin
      src_open_r <= 1'b1;
    end else if (!o_src_busy) begin
      src_open_r <= 1'b0;
    end
  end

  // Remember the parity taken and time the word still open
  always_ff @(posedge i_dst_clk) begin
    if ((!u_pulse.dst_xrst_n && !u_pulse.src_xrst_n) || dst_take) begin
      dst_parity_r <= src_parity_r;
    end
    if (!u_pulse.dst_xrst_n || !u_pulse.src_xrst_n || !src_open_r) begin
      dst_got_r  <= 1'b0;
      dst_wait_r <= '0;
    end else if (o_dst_valid) begin
      dst_got_r <= 1'b1;
    end else if (!dst_got_r && dst_wait_r != 3'd7) begin
      dst_wait_r <= dst_wait_r + 1'b1;
    end
  end

  // A word taken differs from the last one taken, so none is taken twice
  word_taken_once :
  assert property (@(posedge i_dst_clk) disable iff (!u_pulse.dst_xrst_n)
      dst_take |-> src_parity_r != dst_parity_r);

  word_own_value :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n)
      o_dst_valid |-> o_dst_word == src_sent_r);

  word_in_time :
  assert property (@(posedge i_dst_clk) disable iff (!u_pulse.dst_xrst_n) 32'(dst_wait_r) <= BOUND);
`endif

endmodule
