// FIFO order and flags

module formal_fifo #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_tag
);

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [LEVEL_W-1:0] o_level;
  logic               started_r = 1'b0;
  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] count_r;
  logic               tracking_r;
  logic [LEVEL_W-1:0] ahead_r;
  logic [  WIDTH-1:0] tag_data_r;

  mdp_fifo u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_level(o_level)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Count accepted words
  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Follow one tagged word and the words ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
    end else if (!tracking_r) begin
      if (push && i_tag) begin
        tracking_r <= 1'b1;
        ahead_r    <= count_r - LEVEL_W'(pop);
        tag_data_r <= i_data;
      end
    end else if (pop) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // Flags follow the count
  flags_exact :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (o_valid == (count_r != '0)) && (o_ready == (count_r != FULL_LEVEL)) && (o_level == count_r));

  count_in_range :
  assert property (@(posedge i_clk) !started_r || count_r <= FULL_LEVEL);

  // The tagged word stays queued and leaves in its turn with its data
  tagged_word_kept :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || ahead_r < count_r);

  tagged_word_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !(tracking_r && pop && ahead_r == '0) ||
      o_data == tag_data_r);

endmodule
