// Asynchronous FIFO order and flags

module formal_afifo #(
    parameter  int unsigned WIDTH     = 2,
    parameter  int unsigned DEPTH     = 4,
    parameter  bit          ANY_RESET = 1'b1,
    localparam int unsigned PTR_W     = $clog2(DEPTH) + 1
) (
    input logic             i_gclk,
    input logic             i_wr_clk,
    input logic             i_wr_rst_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_clk,
    input logic             i_rd_rst_n,
    input logic             i_rd_ready,
    input logic             i_tag,
    // Each side's hold, tied to the FIFO's own by the proof script
    input logic             i_wr_live,
    input logic             i_rd_live
);

  localparam logic [PTR_W-1:0] FULL_LEVEL = PTR_W'(DEPTH);

  // Settling time of a pointer crossing, in edges of the receiving clock
  localparam int unsigned SETTLE = 3;

  logic             o_wr_ready;
  logic [PTR_W-1:0] o_wr_level;
  logic             o_rd_valid;
  logic [WIDTH-1:0] o_rd_data;
  logic [PTR_W-1:0] o_rd_level;

  // Previous step of each clock and sampled signal
  logic             wr_clk_r = 1'b1;
  logic             rd_clk_r = 1'b1;
  logic             wr_rst_n_r;
  logic             rd_rst_n_r;
  logic             wr_live_r;
  logic             rd_live_r;
  logic             push_r;
  logic             pop_r;
  logic             tag_r;
  logic [WIDTH-1:0] wr_data_r;
  logic [WIDTH-1:0] rd_data_r;
  logic             wr_edge;
  logic             rd_edge;
  logic             push;
  logic             pop;
  logic             wr_hold;
  logic             rd_hold;

  // Reference state
  logic             wr_ready_r = 1'b0;
  logic             rd_ready_r = 1'b0;
  logic             ready;
  logic [PTR_W-1:0] pushed_r;
  logic [PTR_W-1:0] popped_r;
  logic [PTR_W-1:0] count;
  logic             wr_seen_r;
  logic             rd_seen_r;
  logic             settled;
  logic [      1:0] wr_quiet_r;
  logic [      1:0] rd_quiet_r;
  logic             tracking_r;
  logic [PTR_W-1:0] ahead_r;
  logic [WIDTH-1:0] tag_data_r;

  mdp_afifo u_afifo (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(o_wr_ready),
      .i_wr_data (i_wr_data),
      .o_wr_level(o_wr_level),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(o_rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (o_rd_data),
      .o_rd_level(o_rd_level)
  );

  // Sample each side at its rising edges
  always_ff @(posedge i_gclk) begin
    wr_clk_r   <= i_wr_clk;
    rd_clk_r   <= i_rd_clk;
    wr_rst_n_r <= i_wr_rst_n;
    rd_rst_n_r <= i_rd_rst_n;
    wr_live_r  <= i_wr_live;
    rd_live_r  <= i_rd_live;
    push_r     <= i_wr_valid && o_wr_ready;
    pop_r      <= o_rd_valid && i_rd_ready;
    tag_r      <= i_tag;
    wr_data_r  <= i_wr_data;
    rd_data_r  <= o_rd_data;
  end

  assign wr_edge = i_wr_clk && !wr_clk_r;
  assign rd_edge = i_rd_clk && !rd_clk_r;
  assign push    = wr_edge && push_r;
  assign pop     = rd_edge && pop_r;
  assign wr_hold = wr_edge && !wr_live_r;
  assign rd_hold = rd_edge && !rd_live_r;

  // Start with both sides reset
  always_ff @(posedge i_gclk) begin
    if (wr_edge && !wr_rst_n_r) begin
      wr_ready_r <= 1'b1;
    end
    if (rd_edge && !rd_rst_n_r) begin
      rd_ready_r <= 1'b1;
    end
  end

  assign ready = wr_ready_r && rd_ready_r;

  always_comb begin
    if (!ready) begin
      assume (!i_wr_rst_n && !i_rd_rst_n);
    end else if (!ANY_RESET) begin
      assume (i_wr_rst_n && i_rd_rst_n);
    end
  end

  // Count words as the pointers do, each cleared by its own side's hold
  always_ff @(posedge i_gclk) begin
    if (!ready || wr_hold) begin
      pushed_r <= '0;
    end else if (push) begin
      pushed_r <= pushed_r + 1'b1;
    end
    if (!ready || rd_hold) begin
      popped_r <= '0;
    end else if (pop) begin
      popped_r <= popped_r + 1'b1;
    end
  end

  assign count = pushed_r + PTR_W'(push && !wr_hold) - popped_r - PTR_W'(pop && !rd_hold);

  // Check only once both sides have run since the last hold of either
  always_ff @(posedge i_gclk) begin
    if (!ready || wr_hold || rd_hold) begin
      wr_seen_r <= 1'b0;
      rd_seen_r <= 1'b0;
    end else begin
      if (wr_edge) begin
        wr_seen_r <= 1'b1;
      end
      if (rd_edge) begin
        rd_seen_r <= 1'b1;
      end
    end
  end

  assign settled = wr_seen_r && rd_seen_r;

  // Count running edges of each side since the other side last moved its
  // pointer
  always_ff @(posedge i_gclk) begin
    if (!ready || push || wr_hold || rd_hold) begin
      rd_quiet_r <= '0;
    end else if (rd_edge && rd_live_r && rd_quiet_r != 2'(SETTLE)) begin
      rd_quiet_r <= rd_quiet_r + 1'b1;
    end
    if (!ready || pop || rd_hold || wr_hold) begin
      wr_quiet_r <= '0;
    end else if (wr_edge && wr_live_r && wr_quiet_r != 2'(SETTLE)) begin
      wr_quiet_r <= wr_quiet_r + 1'b1;
    end
  end

  // Follow one tagged word
  always_ff @(posedge i_gclk) begin
    if (!ready || wr_hold || rd_hold || !settled) begin
      tracking_r <= 1'b0;
    end else if (!tracking_r) begin
      if (push && tag_r) begin
        tracking_r <= 1'b1;
        ahead_r    <= count - 1'b1;
        tag_data_r <= wr_data_r;
      end
    end else if (pop) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // Never more words than the depth, flags never wrong, exact once settled
  always_comb begin
    if (ready && settled) begin
      count_in_range : assert (count <= FULL_LEVEL);
      read_not_empty : assert (!o_rd_valid || count != '0);
      write_not_full : assert (!o_wr_ready || count != FULL_LEVEL);
      read_flag_exact :
      assert (32'(rd_quiet_r) != SETTLE || push || wr_hold || (o_rd_valid == (count != '0) && o_rd_level == count));
      write_flag_exact :
      assert (32'(wr_quiet_r) != SETTLE || pop || rd_hold || (o_wr_ready == (count != FULL_LEVEL) &&
          o_wr_level == count));
      tagged_word_kept : assert (!tracking_r || ahead_r < pushed_r - popped_r);
      tagged_word_in_order :
      assert (!(tracking_r && pop && ahead_r == '0) || rd_data_r == tag_data_r);
    end
  end

endmodule
