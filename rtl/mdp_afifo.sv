// Asynchronous show-ahead FIFO

module mdp_afifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [PTR_W-1:0] o_wr_level,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data,
    output logic [PTR_W-1:0] o_rd_level
);

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("mdp_afifo: DEPTH must be a power of two of at least 4");
  end

  localparam logic [PTR_W-1:0] FULL_LEVEL = PTR_W'(DEPTH);

  // Gray code
  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic wr_xrst_n;
  logic rd_xrst_n;
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] wr_gray_r;
  logic [PTR_W-1:0] wr_bin_nxt;
  logic [PTR_W-1:0] rd_gray_sync;
  logic [PTR_W-1:0] rd_gray_wr;
  logic wr_full;
  logic wr_push;
  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_gray_r;
  logic [PTR_W-1:0] rd_bin_nxt;
  logic [PTR_W-1:0] wr_gray_sync;
  logic [PTR_W-1:0] wr_gray_rd;
  logic rd_empty;
  logic rd_pop;

  // Hold both sides while either is reset
  mdp_reset_sync u_reset_sync (
      .i_a_clk   (i_wr_clk),
      .i_a_rst_n (i_wr_rst_n),
      .i_b_clk   (i_rd_clk),
      .i_b_rst_n (i_rd_rst_n),
      .o_a_xrst_n(wr_xrst_n),
      .o_b_xrst_n(rd_xrst_n)
  );

  // Write side
  assign wr_full = wr_gray_r == {~rd_gray_wr[PTR_W-1-:2], rd_gray_wr[PTR_W-3:0]};
  assign o_wr_ready = wr_xrst_n && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + PTR_W'(wr_push);
  assign o_wr_level = wr_bin_r - gray_to_bin(rd_gray_wr);

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!wr_xrst_n) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= bin_to_gray(wr_bin_nxt);
    end
  end

  // Bring the read pointer over
  // Each pointer passes one stage more than the reset flags. A side therefore
  // is held no later than it can see the other pointer jump back to zero, even
  // when the two synchronizers resolve a cycle apart.
  mdp_sync #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(wr_xrst_n),
      .i_d    (rd_gray_r),
      .o_q    (rd_gray_sync)
  );

  always_ff @(posedge i_wr_clk) begin
    if (!wr_xrst_n) begin
      rd_gray_wr <= '0;
    end else begin
      rd_gray_wr <= rd_gray_sync;
    end
  end

  // Read side
  assign rd_empty = rd_gray_r == wr_gray_rd;
  assign o_rd_valid = rd_xrst_n && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(rd_pop);
  assign o_rd_data = mem_r[rd_bin_r[ADDR_W-1:0]];
  assign o_rd_level = gray_to_bin(wr_gray_rd) - rd_bin_r;

  always_ff @(posedge i_rd_clk) begin
    if (!rd_xrst_n) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= bin_to_gray(rd_bin_nxt);
    end
  end

  // Bring the write pointer over
  mdp_sync #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(rd_xrst_n),
      .i_d    (wr_gray_r),
      .o_q    (wr_gray_sync)
  );

  always_ff @(posedge i_rd_clk) begin
    if (!rd_xrst_n) begin
      wr_gray_rd <= '0;
    end else begin
      wr_gray_rd <= wr_gray_sync;
    end
  end

  afifo_no_write_full :
  assert property (@(posedge i_wr_clk) disable iff (!wr_xrst_n) wr_push |-> o_wr_level < FULL_LEVEL);

  afifo_no_read_empty :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n) rd_pop |-> o_rd_level != '0);

  afifo_wr_level_in_range :
  assert property (@(posedge i_wr_clk) disable iff (!wr_xrst_n) o_wr_level <= FULL_LEVEL);

  afifo_rd_level_in_range :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n) o_rd_level <= FULL_LEVEL);

  afifo_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!wr_xrst_n) $past(
      wr_xrst_n
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);

  afifo_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n) $past(
      rd_xrst_n
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);

  afifo_output_held :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));

`ifndef SYNTHESIS
  // Follow one word at a time from its write to its read
  // The tracking flag is a pair of toggles, one per side. The checks read the
  // other side's pointer directly, which only simulation can do.
  logic             track_set_r;
  logic             track_done_r;
  logic [PTR_W-1:0] track_ptr_r;
  logic [WIDTH-1:0] track_data_r;
  logic             tracking;
  logic [PTR_W-1:0] words;

  assign tracking = track_set_r != track_done_r;
  assign words = wr_bin_r - rd_bin_r;

  always_ff @(posedge i_wr_clk) begin
    if (!wr_xrst_n) begin
      track_set_r <= track_done_r;
    end else if (wr_push && !tracking) begin
      track_set_r  <= !track_set_r;
      track_ptr_r  <= wr_bin_r;
      track_data_r <= i_wr_data;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!rd_xrst_n) begin
      track_done_r <= track_set_r;
    end else if (rd_pop && tracking && rd_bin_r == track_ptr_r) begin
      track_done_r <= track_set_r;
    end
  end

  afifo_word_in_order :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n || !wr_xrst_n)
      rd_pop && tracking && rd_bin_r == track_ptr_r |-> o_rd_data == track_data_r);

  afifo_word_kept :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n || !wr_xrst_n)
      tracking |-> PTR_W'(track_ptr_r - rd_bin_r) < words);

  // Flags against both pointers
  afifo_read_not_empty :
  assert property (@(posedge i_rd_clk) disable iff (!rd_xrst_n || !wr_xrst_n)
      o_rd_valid |-> words != '0 && words <= FULL_LEVEL);

  afifo_write_not_full :
  assert property (@(posedge i_wr_clk) disable iff (!rd_xrst_n || !wr_xrst_n)
      o_wr_ready |-> words < FULL_LEVEL);
`endif

endmodule
