// Write-back write FIFO with burst records

module mdp_wb_fifo
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_alloc,
    input  logic                            i_alloc_plane,
    input  wb_burst_t                       i_alloc_burst,
    output logic      [     WB_FIFO_AW-1:0] o_alloc_slot,
    output logic                            o_room,
    input  logic                            i_write,
    input  logic                            i_write_plane,
    input  logic      [     WB_FIFO_AW-1:0] i_write_slot,
    input  wb_word_t                        i_write_word,
    output logic                            o_burst_valid,
    input  logic                            i_burst_ready,
    output wb_burst_t                       o_burst,
    input  logic                            i_release,
    input  logic      [WB_BEAT_INDEX_W-1:0] i_release_len,
    output logic                            o_word_valid,
    input  logic                            i_word_ready,
    output wb_word_t                        o_word,
    output logic                            o_words_owed,
    output logic                            o_empty
);

  localparam int unsigned PLANES = 2;
  localparam logic [WB_FIFO_LEVEL_W-1:0] ALL_FREE = WB_FIFO_LEVEL_W'(WB_FIFO_WORDS);
  localparam logic [WB_FIFO_LEVEL_W-1:0] BURST_ROOM = WB_FIFO_LEVEL_W'(AXI_MAX_BEATS);

  // Word slots
  logic      [     WB_FIFO_AW-1:0] alloc_slot_r;
  logic      [WB_FIFO_LEVEL_W-1:0] free_r;
  logic      [     WB_FIFO_AW-1:0] read_slot_r;
  logic      [WB_FIFO_LEVEL_W-1:0] owed_r;

  // Burst records
  logic      [       WB_FIFO_AW:0] burst_wr_r;
  logic      [       WB_FIFO_AW:0] burst_rd_r;
  logic      [         PLANES-1:0] open_r;
  logic      [       WB_FIFO_AW:0] open_index_r       [PLANES];

  // Burst record read-out
  logic                            burst_read;
  logic                            burst_move;
  logic                            burst_pop;
  logic                            burst_ram_valid_r;
  logic      [       WB_FIFO_AW:0] burst_ram_index_r;
  wb_burst_t                       burst_ram_data;
  logic                            burst_head_valid_r;
  logic      [       WB_FIFO_AW:0] burst_head_index_r;
  wb_burst_t                       burst_head_r;
  logic                            burst_complete;

  // Word read-out
  logic                            word_read;
  logic                            word_move;
  logic                            word_pop;
  logic                            word_ram_valid_r;
  wb_word_t                        word_ram_data;
  logic                            word_head_valid_r;
  wb_word_t                        word_head_r;

  // Store words and burst records
  mdp_ram_1r1w #(
      .WORDS(WB_FIFO_WORDS),
      .WIDTH(WB_WORD_W)
  ) u_words (
      .i_clk  (i_clk),
      .i_we   (i_write),
      .i_waddr(i_write_slot),
      .i_wdata(i_write_word),
      .i_re   (word_read),
      .i_raddr(read_slot_r),
      .o_rdata(word_ram_data)
  );

  mdp_ram_1r1w #(
      .WORDS(WB_FIFO_WORDS),
      .WIDTH(WB_BURST_W)
  ) u_bursts (
      .i_clk  (i_clk),
      .i_we   (i_alloc),
      .i_waddr(burst_wr_r[WB_FIFO_AW-1:0]),
      .i_wdata(i_alloc_burst),
      .i_re   (burst_read),
      .i_raddr(burst_rd_r[WB_FIFO_AW-1:0]),
      .o_rdata(burst_ram_data)
  );

  // Reserve a burst's slots at its first word
  assign o_alloc_slot = alloc_slot_r;
  assign o_room = free_r >= BURST_ROOM;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alloc_slot_r <= '0;
      free_r       <= ALL_FREE;
      burst_wr_r   <= '0;
      open_r       <= '0;
    end else begin
      if (i_alloc) begin
        alloc_slot_r <= alloc_slot_r + WB_FIFO_AW'(i_alloc_burst.len) + 1'b1;
        burst_wr_r   <= burst_wr_r + 1'b1;
      end
      free_r <= free_r - (i_alloc ? WB_FIFO_LEVEL_W'(i_alloc_burst.len) + 1'b1 : '0) +
          WB_FIFO_LEVEL_W'(word_read);
      for (int p = 0; p < PLANES; p++) begin
        if (i_alloc && (i_alloc_plane == 1'(p)) && !(i_write && i_write_word.last)) begin
          open_r[p] <= 1'b1;
        end else if (i_write && (i_write_plane == 1'(p)) && i_write_word.last) begin
          open_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PLANES; p++) begin
      if (i_alloc && (i_alloc_plane == 1'(p))) begin
        open_index_r[p] <= burst_wr_r;
      end
    end
  end

  // Read burst records ahead
  // A record leaves only when none of its words is still to be written.
  assign burst_pop  = o_burst_valid && i_burst_ready;
  assign burst_move = burst_ram_valid_r && (!burst_head_valid_r || burst_pop);
  assign burst_read = (burst_rd_r != burst_wr_r) && (!burst_ram_valid_r || burst_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      burst_rd_r         <= '0;
      burst_ram_valid_r  <= 1'b0;
      burst_head_valid_r <= 1'b0;
    end else begin
      if (burst_read) begin
        burst_rd_r <= burst_rd_r + 1'b1;
      end
      if (burst_read) begin
        burst_ram_valid_r <= 1'b1;
      end else if (burst_move) begin
        burst_ram_valid_r <= 1'b0;
      end
      if (burst_move) begin
        burst_head_valid_r <= 1'b1;
      end else if (burst_pop) begin
        burst_head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_read) begin
      burst_ram_index_r <= burst_rd_r;
    end
    if (burst_move) begin
      burst_head_r       <= burst_ram_data;
      burst_head_index_r <= burst_ram_index_r;
    end
  end

  always_comb begin
    burst_complete = 1'b1;
    for (int p = 0; p < PLANES; p++) begin
      if (open_r[p] && (open_index_r[p] == burst_head_index_r)) begin
        burst_complete = 1'b0;
      end
    end
  end

  assign o_burst_valid = burst_head_valid_r && burst_complete;
  assign o_burst = burst_head_r;

  // Read the words of released bursts ahead
  assign word_pop = word_head_valid_r && i_word_ready;
  assign word_move = word_ram_valid_r && (!word_head_valid_r || word_pop);
  assign word_read = (owed_r != '0) && (!word_ram_valid_r || word_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_slot_r       <= '0;
      owed_r            <= '0;
      word_ram_valid_r  <= 1'b0;
      word_head_valid_r <= 1'b0;
    end else begin
      if (word_read) begin
        read_slot_r <= read_slot_r + 1'b1;
      end
      owed_r <= owed_r + (i_release ? WB_FIFO_LEVEL_W'(i_release_len) + 1'b1 : '0) -
          WB_FIFO_LEVEL_W'(word_read);
      if (word_read) begin
        word_ram_valid_r <= 1'b1;
      end else if (word_move) begin
        word_ram_valid_r <= 1'b0;
      end
      if (word_move) begin
        word_head_valid_r <= 1'b1;
      end else if (word_pop) begin
        word_head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_move) begin
      word_head_r <= word_ram_data;
    end
  end

  assign o_word_valid = word_head_valid_r;
  assign o_word = word_head_r;
  assign o_words_owed = (owed_r != '0) || word_ram_valid_r || word_head_valid_r;
  assign o_empty = (free_r == ALL_FREE) && (burst_rd_r == burst_wr_r) && !burst_ram_valid_r &&
      !burst_head_valid_r && !o_words_owed;

  // Slots and records never overrun
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_alloc |-> free_r > WB_FIFO_LEVEL_W'(i_alloc_burst.len));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_alloc |-> (burst_wr_r - burst_rd_r) < (WB_FIFO_AW + 1)'(WB_FIFO_WORDS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_release |-> WB_FIFO_LEVEL_W'(i_release_len) < WB_FIFO_LEVEL_W'(WB_FIFO_WORDS) - owed_r);

endmodule
