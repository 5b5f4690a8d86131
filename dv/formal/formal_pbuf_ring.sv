// Pixel buffer ring pointers and levels

module formal_pbuf_ring
  import mdp_pkg::*;
#(
    localparam int unsigned ADDR_W = PBUF_WORD_AW,
    localparam int unsigned FILL_W = $clog2(PBUF_WORDS + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input ring_cfg_t              i_cfg,
    input logic                   i_load,
    input logic                   i_flush,
    input logic                   i_active,
    input logic      [       2:0] i_reserve,
    input logic                   i_push,
    input logic      [       3:0] i_publish,
    input logic      [       1:0] i_grant,
    input logic      [       2:0] i_retire,
    input logic      [       2:0] i_release,
    // Ring state, tied to the ring's own registers by the proof script so
    // that induction can relate it to the reference
    input logic      [ADDR_W-1:0] i_state_base,
    input logic      [FILL_W-1:0] i_state_size,
    input logic      [FILL_W-1:0] i_state_wr,
    input logic      [FILL_W-1:0] i_state_rd,
    input logic      [FILL_W-1:0] i_state_awaited,
    input logic      [      11:0] i_state_urgent,
    input logic      [      11:0] i_state_low,
    input logic      [      11:0] i_state_high,
    input logic      [FILL_W-1:0] i_state_used
);

  localparam int unsigned SEG_WORDS = PBUF_SEG_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned THRESH_WORDS = PBUF_THRESH_UNIT / AXI_BEAT_BYTES;

  logic [ADDR_W-1:0] o_base;
  logic [FILL_W-1:0] o_size;
  logic [ADDR_W-1:0] o_write_addr;
  logic [ADDR_W-1:0] o_read_addr0;
  logic [ADDR_W-1:0] o_read_addr1;
  logic [FILL_W-1:0] o_level;
  logic [FILL_W-1:0] o_free;
  logic              o_request;
  logic              o_urgent;
  logic              o_pending;

  logic              started_r = 1'b0;
  logic [ADDR_W-1:0] base_r;
  logic [FILL_W-1:0] size_r;
  logic [      31:0] urgent_r;
  logic [      31:0] low_r;
  logic [      31:0] high_r;
  logic [FILL_W-1:0] reserved_r;
  logic [FILL_W-1:0] pushed_r;
  logic [FILL_W-1:0] published_r;
  logic [FILL_W-1:0] granted_r;
  logic [FILL_W-1:0] released_r;
  logic [       1:0] last_grant_r;
  logic [FILL_W-1:0] write_offset_r;
  logic [FILL_W-1:0] read_offset_r;
  logic [FILL_W-1:0] read_next;
  logic [FILL_W-1:0] read_second;
  logic [FILL_W-1:0] unpushed;
  logic [FILL_W-1:0] unpublished;
  logic [FILL_W-1:0] ungranted;
  logic [FILL_W-1:0] unreleased;
  logic [      31:0] reserved_now;

  mdp_pbuf_ring u_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_load      (i_load),
      .i_flush     (i_flush),
      .i_active    (i_active),
      .i_reserve   (i_reserve),
      .i_push      (i_push),
      .i_publish   (i_publish),
      .i_grant     (i_grant),
      .i_retire    (i_retire),
      .i_release   (i_release),
      .o_base      (o_base),
      .o_size      (o_size),
      .o_write_addr(o_write_addr),
      .o_read_addr0(o_read_addr0),
      .o_read_addr1(o_read_addr1),
      .o_level     (o_level),
      .o_free      (o_free),
      .o_request   (o_request),
      .o_urgent    (o_urgent),
      .o_pending   (o_pending)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Words in each state since the last flush
  assign unpushed    = reserved_r - pushed_r;
  assign unpublished = pushed_r - published_r;
  assign ungranted   = published_r - granted_r;
  assign unreleased  = granted_r - released_r;

  // Reserved words, counting the reservation that arrives in this cycle
  assign reserved_now = 32'(reserved_r - released_r) + 32'(i_reserve);

  // Traffic as the buffer makes it: a ring is loaded only at a layer start,
  // which also flushes it, with a ring that the checker accepts. Space is
  // reserved within the space free before the reservation arrives, which
  // holds in a flush cycle too since the burst was picked earlier, beats
  // arrive for reserved words and are published after they arrive, grants
  // stay within the data level and each grant is released in the next cycle.
  // Passes of rotated planes, which retire words without a grant, have their
  // own proof (see pbuf_pass.sby).
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_load) begin
      assume (i_flush && i_cfg.size != '0 && 32'(i_cfg.base) + 32'(i_cfg.size) <= PBUF_SEGS);
    end
    if (i_rst_n) begin
      assume (reserved_now <= 32'(size_r) && i_reserve <= 3'd4);
    end
    if (i_rst_n && !i_flush) begin
      assume (!i_push || unpushed != '0);
      assume (32'(i_publish) <= 32'(unpublished) && i_publish <= 4'd8);
      assume (i_grant != 2'd3 && 32'(i_grant) <= 32'(ungranted));
      assume (i_retire == '0);
      assume (i_release == 3'(last_grant_r));
    end
  end

  // Reference ring: words counted since the last flush, offsets from the base
  assign read_next = (read_offset_r + FILL_W'(i_grant) >= size_r) ?
      read_offset_r + FILL_W'(i_grant) - size_r : read_offset_r + FILL_W'(i_grant);
  assign read_second = (read_offset_r + 1'b1 == size_r) ? '0 : read_offset_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r   <= '0;
      size_r   <= '0;
      urgent_r <= '0;
      low_r    <= '0;
      high_r   <= '0;
    end else if (i_load) begin
      base_r   <= ADDR_W'(i_cfg.base) * ADDR_W'(SEG_WORDS);
      size_r   <= FILL_W'(i_cfg.size) * FILL_W'(SEG_WORDS);
      urgent_r <= 32'(i_cfg.urgent) * THRESH_WORDS;
      low_r    <= 32'(i_cfg.low) * THRESH_WORDS;
      high_r   <= 32'(i_cfg.high) * THRESH_WORDS;
    end
    if (!i_rst_n || i_flush) begin
      reserved_r     <= '0;
      pushed_r       <= '0;
      published_r    <= '0;
      granted_r      <= '0;
      released_r     <= '0;
      last_grant_r   <= '0;
      write_offset_r <= '0;
      read_offset_r  <= '0;
    end else begin
      reserved_r   <= reserved_r + FILL_W'(i_reserve);
      pushed_r     <= pushed_r + FILL_W'(i_push);
      published_r  <= published_r + FILL_W'(i_publish);
      granted_r    <= granted_r + FILL_W'(i_grant);
      released_r   <= released_r + FILL_W'(i_release);
      last_grant_r <= i_grant;
      if (i_push) begin
        write_offset_r <= (write_offset_r + 1'b1 == size_r) ? '0 : write_offset_r + 1'b1;
      end
      read_offset_r <= read_next;
    end
  end

  // Reference and ring state agree, and the reference stays consistent
  state_matches :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (i_state_size == size_r && i_state_awaited == unpushed &&
       32'(i_state_urgent) == urgent_r && 32'(i_state_low) == low_r &&
       32'(i_state_high) == high_r && i_state_used == reserved_r - released_r &&
       (size_r == '0 ||
       (i_state_base == base_r && i_state_wr == write_offset_r &&
        i_state_rd == read_offset_r))));

  reference_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (32'(size_r) % SEG_WORDS == 0 && 32'(base_r) % SEG_WORDS == 0 &&
       32'(base_r) + 32'(size_r) <= PBUF_WORDS && 32'(unreleased) == 32'(last_grant_r) &&
       last_grant_r != 2'd3 && 32'(unpushed) + 32'(unpublished) + 32'(ungranted) +
       32'(unreleased) <= 32'(size_r)));

  // Levels within the ring
  levels_in_ring :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (o_level <= size_r - o_free && o_free <= size_r));

  levels_follow_traffic :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (o_level == ungranted &&
       o_free == size_r - (reserved_r - released_r) - FILL_W'(i_reserve)));

  // The request counts the reservation in flight: never at or past HIGH with
  // it, and always below LOW and HIGH with it
  request_below_high :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !o_request ||
      (i_active && reserved_now < high_r));

  request_below_low :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !i_active ||
      reserved_now >= low_r || reserved_now >= high_r || o_request);

  // Each beat lands at the next word of its own ring, and reads follow
  write_in_ring :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || size_r == '0 ||
      o_write_addr == base_r + ADDR_W'(write_offset_r));

  read_in_ring :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || size_r == '0 ||
      (o_read_addr0 == base_r + ADDR_W'(read_offset_r) &&
       o_read_addr1 == base_r + ADDR_W'(read_second)));

  offsets_in_ring :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || size_r == '0 ||
      (write_offset_r < size_r && read_offset_r < size_r));

  // A plane is urgent while its level is below URGENT and its frame is owed:
  // the generator is active, or a reservation or a reserved beat is on its way
  urgent_while_owed :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (o_urgent == ((i_active || i_reserve != '0 || unpushed != '0) &&
                    32'(o_level) < urgent_r)));

  // Unread words never exceed the ring, so a beat never lands on one
  unread_within_ring :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || (pushed_r - released_r <= size_r));

endmodule
