// Ring state of one plane

module mdp_pbuf_ring
  import mdp_pkg::*;
#(
    // Buffer and segment sizes in words; the formal proof of passes shrinks them
    parameter  int unsigned WORDS     = PBUF_WORDS,
    parameter  int unsigned SEG_WORDS = PBUF_SEG_BYTES / AXI_BEAT_BYTES,
    localparam int unsigned ADDR_W    = $clog2(WORDS),
    localparam int unsigned FILL_W    = $clog2(WORDS + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  ring_cfg_t              i_cfg,
    input  logic                   i_load,
    input  logic                   i_flush,
    input  logic                   i_active,
    input  logic      [       2:0] i_reserve,
    input  logic                   i_push,
    input  logic      [       3:0] i_publish,
    input  logic      [       1:0] i_grant,
    input  logic      [       2:0] i_retire,
    input  logic      [       2:0] i_release,
    output logic      [ADDR_W-1:0] o_base,
    output logic      [FILL_W-1:0] o_size,
    output logic      [ADDR_W-1:0] o_write_addr,
    output logic      [ADDR_W-1:0] o_read_addr0,
    output logic      [ADDR_W-1:0] o_read_addr1,
    output logic      [FILL_W-1:0] o_level,
    output logic      [FILL_W-1:0] o_free,
    output logic                   o_request,
    output logic                   o_urgent,
    output logic                   o_pending
);

  localparam int unsigned SEG_WORDS_SHIFT = $clog2(SEG_WORDS);
  localparam int unsigned THRESH_SHIFT = $clog2(PBUF_THRESH_UNIT / AXI_BEAT_BYTES);
  localparam int unsigned THRESH_WORDS_W = PBUF_THRESH_W + THRESH_SHIFT;

  logic [        ADDR_W-1:0] base_r;
  logic [        FILL_W-1:0] size_r;
  logic [THRESH_WORDS_W-1:0] low_r;
  logic [THRESH_WORDS_W-1:0] high_r;
  logic [THRESH_WORDS_W-1:0] urgent_r;
  logic [        FILL_W-1:0] wr_r;
  logic [        FILL_W-1:0] rd_r;
  logic [        FILL_W-1:0] level_r;
  logic [        FILL_W-1:0] used_r;
  logic [        FILL_W-1:0] free_r;
  logic                      filling_r;
  logic [        FILL_W-1:0] awaited_r;
  logic [        FILL_W-1:0] used_now;
  logic [        FILL_W-1:0] free_now;
  logic                      delivering;
  logic [        FILL_W-1:0] wr_next;
  logic [        FILL_W-1:0] rd_plus_one;
  logic [        FILL_W-1:0] rd_plus_two;
  logic [        FILL_W-1:0] rd_second;
  logic [        FILL_W-1:0] rd_third;
  logic [        FILL_W-1:0] rd_next;
  logic                      request;

  // Step the ring pointers with wrap at the ring size
  // Both read steps are formed from registers so that the grant, which comes
  // late from the read arbiter, only selects one of them.
  assign wr_next = (wr_r + 1'b1 == size_r) ? '0 : wr_r + 1'b1;
  assign rd_plus_one = rd_r + 1'b1;
  assign rd_plus_two = rd_r + FILL_W'(2);
  assign rd_second = (rd_plus_one == size_r) ? '0 : rd_plus_one;
  assign rd_third = (rd_plus_two >= size_r) ? rd_plus_two - size_r : rd_plus_two;

  always_comb begin
    unique case (i_grant)
      2'd1: rd_next = rd_second;
      2'd2: rd_next = rd_third;
      default: rd_next = rd_r;
    endcase
  end

  // Count the reservation that arrives in this cycle
  // The fetch picks its next burst from this free space and request, so the
  // reservation it sent in the previous cycle must already be taken off here.
  assign used_now = used_r + FILL_W'(i_reserve);
  assign free_now = free_r - FILL_W'(i_reserve);

  // Request from LOW until HIGH, counting reserved space
  assign request = i_active && (32'(used_now) < 32'(high_r)) &&
      (filling_r || (32'(used_now) < 32'(low_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
      size_r <= '0;
      low_r <= '0;
      high_r <= '0;
      urgent_r <= '0;
    end else if (i_load) begin
      base_r <= ADDR_W'(i_cfg.base) << SEG_WORDS_SHIFT;
      size_r <= FILL_W'(i_cfg.size) << SEG_WORDS_SHIFT;
      low_r <= THRESH_WORDS_W'(i_cfg.low) << THRESH_SHIFT;
      high_r <= THRESH_WORDS_W'(i_cfg.high) << THRESH_SHIFT;
      urgent_r <= THRESH_WORDS_W'(i_cfg.urgent) << THRESH_SHIFT;
    end
  end

  // Empty the ring at a flush, else account for this cycle's traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      level_r <= '0;
      used_r <= '0;
      free_r <= '0;
      filling_r <= 1'b0;
      awaited_r <= '0;
    end else if (i_flush) begin
      wr_r <= '0;
      rd_r <= '0;
      level_r <= '0;
      used_r <= '0;
      free_r <= i_load ? (FILL_W'(i_cfg.size) << SEG_WORDS_SHIFT) : size_r;
      filling_r <= 1'b0;
      awaited_r <= '0;
    end else begin
      if (i_push) begin
        wr_r <= wr_next;
      end
      rd_r <= rd_next;
      // A plane either is granted reads or retires tiles, never both, so
      // one operand of the late level sum serves both
      level_r <= level_r + FILL_W'(i_publish) - FILL_W'({1'b0, i_grant} | i_retire);
      used_r <= used_r + FILL_W'(i_reserve) - FILL_W'(i_release);
      free_r <= free_r - FILL_W'(i_reserve) + FILL_W'(i_release);
      filling_r <= request;
      awaited_r <= awaited_r + FILL_W'(i_reserve) - FILL_W'(i_push);
    end
  end

  // Keep the frame owed while bursts are left to issue or on their way
  assign delivering = i_active || (i_reserve != '0) || (awaited_r != '0);

  assign o_base = base_r;
  assign o_size = size_r;
  assign o_write_addr = base_r + ADDR_W'(wr_r);
  assign o_read_addr0 = base_r + ADDR_W'(rd_r);
  assign o_read_addr1 = base_r + ADDR_W'(rd_second);
  assign o_level = level_r;
  assign o_free = free_now;
  assign o_request = request;
  assign o_pending = i_active || (used_r != '0);
  assign o_urgent = delivering && (32'(level_r) < 32'(urgent_r));

  reservation_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush |-> (32'(i_reserve) <= 32'(free_r)));

  data_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= used_r);

  reservation_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r + free_r == size_r);

  grant_within_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush |-> (32'(i_grant) + 32'(i_retire) <= 32'(level_r)));

  grant_or_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant == '0 || i_retire == '0);

  pointers_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      size_r != '0 |-> wr_r < size_r && rd_r < size_r);

  level_within_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= used_r && used_r <= size_r);

  reservation_in_flight_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush |-> 32'(used_r) + 32'(i_reserve) <= 32'(size_r) &&
      32'(o_free) + 32'(used_now) == 32'(size_r));

  reservation_below_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush && i_reserve != '0 |-> 32'(used_r) < 32'(high_r));

  beat_was_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush && i_push |-> awaited_r != '0);

  awaited_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awaited_r <= used_r - level_r);

  not_urgent_when_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_active && i_reserve == '0 && awaited_r == '0 |-> !o_urgent);

endmodule
