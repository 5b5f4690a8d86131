// Single-clock show-ahead FIFO

module mdp_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [LEVEL_W-1:0] level_r;
  logic push;
  logic pop;

  // Handshakes
  // Ready means not full, so a full FIFO takes no push even in a cycle with a
  // pop. This keeps i_ready out of the o_ready path.
  assign o_ready = i_rst_n && (level_r != FULL_LEVEL);
  assign o_valid = i_rst_n && (level_r != '0);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_data = mem_r[rd_addr_r];
  assign o_level = level_r;

  // Store pushed words
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_addr_r] <= i_data;
    end
  end

  // Advance pointers and level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      level_r   <= '0;
    end else begin
      if (push) begin
        wr_addr_r <= (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      end
      if (pop) begin
        rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
      if (push && !pop) begin
        level_r <= level_r + 1'b1;
      end else if (pop && !push) begin
        level_r <= level_r - 1'b1;
      end
    end
  end

  fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !pop |-> level_r < FULL_LEVEL);

  fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> level_r != '0);

  fifo_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

`ifndef SYNTHESIS
  // Follow one word at a time through the queue
  logic [LEVEL_W-1:0] words_r;
  logic               track_r;
  logic [LEVEL_W-1:0] track_ahead_r;
  logic [  WIDTH-1:0] track_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r <= '0;
      track_r <= 1'b0;
    end else begin
      words_r <= words_r + LEVEL_W'(push) - LEVEL_W'(pop);
      if (!track_r) begin
        if (push) begin
          track_r       <= 1'b1;
          track_ahead_r <= words_r - LEVEL_W'(pop);
          track_data_r  <= i_data;
        end
      end else if (pop) begin
        if (track_ahead_r == '0) begin
          track_r <= 1'b0;
        end else begin
          track_ahead_r <= track_ahead_r - 1'b1;
        end
      end
    end
  end

  fifo_flags_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == (words_r != '0) && o_ready == (words_r != FULL_LEVEL) && o_level == words_r);

  fifo_word_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r |-> track_ahead_r < words_r);

  fifo_word_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r && pop && track_ahead_r == '0 |-> o_data == track_data_r);
`endif

endmodule
