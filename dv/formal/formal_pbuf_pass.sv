// Passes of a rotated plane over its ring

module formal_pbuf_pass
  import mdp_pkg::*;
#(
    // Buffer of 16 words in segments of one tile, walks of at most 3 strips
    // of 3 tiles: the sizes are small, the walk's rules are those of the design
    parameter  int unsigned WORDS     = 16,
    parameter  int unsigned SEG_WORDS = 4,
    parameter  int unsigned WALK_W    = 2,
    // Plane 1 of its layer
    parameter  bit          CHROMA    = 1'b0,
    // Cycles that the pass may take to offer a published tile: two per tile
    // of a strip that no line needs, and the entries of two strips
    parameter  int unsigned WAIT_MAX  = 2 * (1 << WALK_W) + 4,
    // Also cover the ways of a walk
    parameter  bit          COVER     = 1'b0,
    localparam int unsigned ADDR_W    = $clog2(WORDS),
    localparam int unsigned FILL_W    = $clog2(WORDS + 1),
    localparam int unsigned TILE_W    = 2 * WALK_W + 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic              i_hit,
    input rot_e              i_rotation,
    input fmt_e              i_fmt,
    input logic              i_field_fetch,
    input logic              i_field,
    input tile_walk_t        i_walk,
    input ring_cfg_t         i_ring,
    input logic              i_issue,
    input logic              i_push,
    input logic              i_publish,
    input logic              i_pick_try
);

  localparam int unsigned SEGS = WORDS / SEG_WORDS;
  localparam int unsigned TILE_WORDS = 4;

  logic              started_r = 1'b0;
  logic              on;
  logic              flush;

  // Ring and pass under test
  logic [ADDR_W-1:0] ring_base;
  logic [FILL_W-1:0] ring_size;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr0;
  logic [ADDR_W-1:0] read_addr1;
  logic [FILL_W-1:0] level;
  logic [FILL_W-1:0] free;
  logic              request;
  logic              urgent;
  logic              pending;
  logic [       2:0] reserve;
  logic [       3:0] publish;
  logic [       2:0] release_words;
  logic              pick;
  logic              rotated;
  logic              ready;
  logic [ADDR_W-1:0] addr;
  logic [       1:0] words;
  logic              first;
  logic [       1:0] reverse;
  logic [       2:0] retire;
  logic [       2:0] pass_release;
  logic              waiting;
  logic [       2:0] read_release_r;

  assign flush = i_start || i_hit;
  assign on = i_rst_n && started_r;

  // The proof script elaborates the ring and the pass with these sizes
  mdp_pbuf_ring u_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_ring),
      .i_load      (i_start),
      .i_flush     (flush),
      .i_active    (1'b1),
      .i_reserve   (reserve),
      .i_push      (i_push && !flush),
      .i_publish   (publish),
      .i_grant     (2'd0),
      .i_retire    (retire),
      .i_release   (release_words),
      .o_base      (ring_base),
      .o_size      (ring_size),
      .o_write_addr(write_addr),
      .o_read_addr0(read_addr0),
      .o_read_addr1(read_addr1),
      .o_level     (level),
      .o_free      (free),
      .o_request   (request),
      .o_urgent    (urgent),
      .o_pending   (pending)
  );

  mdp_pbuf_pass u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rotation   (i_rotation),
      .i_fmt        (i_fmt),
      .i_field_fetch(i_field_fetch),
      .i_walk       (i_walk),
      .i_field      (i_field),
      .i_load       (i_start),
      .i_flush      (flush),
      .i_base       (ring_base),
      .i_size       (ring_size),
      .i_level      (level),
      .i_pick       (pick),
      .o_rotated    (rotated),
      .o_ready      (ready),
      .o_addr       (addr),
      .o_words      (words),
      .o_first      (first),
      .o_reverse    (reverse),
      .o_retire     (retire),
      .o_release    (pass_release),
      .o_waiting    (waiting)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Settings of the frame, taken at its start
  rot_e               rotation_r;
  logic               field_fetch_r;
  logic               parity_r;
  logic [ WALK_W-1:0] strips_r;
  logic [ WALK_W-1:0] tiles_r;
  logic               line_first_r;
  logic [   WALK_W:0] lines_r;
  logic               head_word_r;
  logic               tail_word_r;
  logic [ADDR_W-1:0]  base_r;
  logic [FILL_W-1:0]  size_r;
  logic [       1:0]  element_r;

  // Element size codes by the table of tiled surfaces: 1, 2 and 4 bytes
  function automatic logic [1:0] element_code(input fmt_e fmt);
    logic [1:0] code;
    code = 2'd3;
    if (CHROMA) begin
      code = (fmt == FMT_P010) ? 2'd3 : 2'd2;
    end else if (fmt == FMT_RGB565 || fmt == FMT_ARGB1555 || fmt == FMT_ARGB4444 ||
                 fmt == FMT_P010) begin
      code = 2'd2;
    end else if (fmt == FMT_INDEX8 || fmt == FMT_NV12 || fmt == FMT_NV21) begin
      code = 2'd1;
    end
    return code;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_r <= ROT_NONE;
      strips_r   <= '0;
      tiles_r    <= '0;
      lines_r    <= '0;
    end else if (i_start) begin
      rotation_r    <= i_rotation;
      field_fetch_r <= i_field_fetch;
      parity_r      <= i_field;
      strips_r      <= WALK_W'(i_walk.strips);
      tiles_r       <= WALK_W'(i_walk.tiles);
      line_first_r  <= i_walk.line_first;
      lines_r       <= (WALK_W + 1)'(i_walk.lines);
      head_word_r   <= i_walk.head >= TILE_OFFSET_W'(32);
      tail_word_r   <= i_walk.tail >= TILE_OFFSET_W'(32);
      base_r        <= ADDR_W'(32'(i_ring.base) * SEG_WORDS);
      size_r        <= FILL_W'(32'(i_ring.size) * SEG_WORDS);
      element_r     <= element_code(i_fmt);
    end
  end

  // Traffic since the last flush, in tiles: issued, arrived words, published,
  // and released
  logic [TILE_W-1:0] issued_r;
  logic [TILE_W+2:0] arrived_r;
  logic [TILE_W-1:0] published_r;
  logic [TILE_W-1:0] released_r;
  logic [TILE_W-1:0] frame_tiles;
  logic              rotated_frame;

  assign frame_tiles = TILE_W'(strips_r) * TILE_W'(tiles_r);
  assign rotated_frame = rotation_r == ROT_90 || rotation_r == ROT_270;
  assign reserve = (i_issue && !flush) ? 3'(TILE_WORDS) : 3'd0;
  assign publish = (i_publish && !flush) ? 4'(TILE_WORDS) : 4'd0;
  assign pick = i_pick_try && ready && !flush;

  // Release a read's tile in the next cycle, as the buffer's read slot does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      read_release_r <= '0;
    end else begin
      read_release_r <= pick ? retire : 3'd0;
    end
  end

  assign release_words = read_release_r | pass_release;

  // Reference walk by the passes' rules: line i of the plane is needed when
  // the layer has no FIELD_FETCH or i has the field's parity; its walk
  // position is w = line_first + i, in strip w / 2 and tile column w mod 2
  // (90 degrees) or 1 - w mod 2 (270 degrees). A pass reads every tile of the
  // strip in walk order.
  logic [  WALK_W:0] line_r;
  logic [WALK_W-1:0] tile_r;
  logic              walk_done;
  logic [WALK_W+1:0] position;
  logic [  WALK_W:0] strip;
  logic              column;
  logic [  WALK_W:0] line_step;
  logic [WALK_W+1:0] next_position;
  logic              last_pass;
  logic [TILE_W-1:0] read_tile;
  logic [TILE_W+1:0] read_offset;
  logic [ADDR_W-1:0] read_addr;
  logic              drop_head;
  logic              drop_tail;

  assign walk_done = line_r >= lines_r;
  assign position = (WALK_W + 2)'(line_first_r) + (WALK_W + 2)'(line_r);
  assign strip = position[WALK_W+1:1];
  assign column = (rotation_r == ROT_90) ? position[0] : !position[0];
  assign line_step = field_fetch_r ? (WALK_W + 1)'(2) : (WALK_W + 1)'(1);
  assign next_position = position + (WALK_W + 2)'(line_step);
  assign last_pass = (32'(line_r) + 32'(line_step) >= 32'(lines_r)) ||
      (next_position[WALK_W+1:1] != strip);
  assign read_tile = TILE_W'(strip) * TILE_W'(tiles_r) + TILE_W'(tile_r);
  assign read_offset = {read_tile, 2'b00} % (TILE_W + 2)'(size_r);
  assign read_addr = base_r + ADDR_W'(read_offset) + ADDR_W'({column, 1'b0});
  assign drop_head = head_word_r && tile_r == '0;
  assign drop_tail = tail_word_r && 32'(tile_r) + 1 == 32'(tiles_r);

  // A strip that no line needs: neither of its walk positions 2s and 2s + 1
  // holds a needed line
  function automatic logic strip_needed(input logic [WALK_W:0] s);
    logic needed;
    needed = 1'b0;
    for (int k = 0; k < 2; k++) begin
      int w;
      int i;
      w = 2 * int'(s) + k;
      i = w - int'(line_first_r);
      if (i >= 0 && i < int'(lines_r) && (!field_fetch_r || (i % 2) == int'(parity_r))) begin
        needed = 1'b1;
      end
    end
    return needed;
  endfunction

  // Strip and tile of the next tile to release
  logic [  WALK_W:0] release_strip_r;
  logic [WALK_W-1:0] release_tile_r;
  logic              release_skipped;

  assign release_skipped = !strip_needed(release_strip_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      release_strip_r <= '0;
      release_tile_r  <= '0;
    end else if (retire != '0) begin
      if (32'(release_tile_r) + 1 == 32'(tiles_r)) begin
        release_tile_r  <= '0;
        release_strip_r <= release_strip_r + 1'b1;
      end else begin
        release_tile_r <= release_tile_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      issued_r    <= '0;
      arrived_r   <= '0;
      published_r <= '0;
      released_r  <= '0;
      line_r      <= (i_start ? (i_field_fetch && i_field) : (field_fetch_r && parity_r)) ?
          (WALK_W + 1)'(1) : '0;
      tile_r      <= '0;
    end else begin
      issued_r    <= issued_r + TILE_W'(i_issue);
      arrived_r   <= arrived_r + (TILE_W + 3)'(i_push);
      published_r <= published_r + TILE_W'(i_publish);
      released_r  <= released_r + TILE_W'(retire != '0);
      if (pick) begin
        if (32'(tile_r) + 1 == 32'(tiles_r)) begin
          tile_r <= '0;
          line_r <= line_r + line_step;
        end else begin
          tile_r <= tile_r + 1'b1;
        end
      end
    end
  end

  // Cycles that the next tile of the walk has been published and the pass
  // does not offer it
  logic [7:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || ready || !rotated_frame || walk_done || read_tile >= published_r) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // What the fetch and the checker guarantee: a frame starts with a ring of
  // two strips at least inside the buffer and a walk whose strips hold its
  // lines; the fetch issues the frame's tiles within the free space, a tile's
  // four beats arrive after its issue and it is published after its last beat.
  // The ring's free space already counts the tile issued in this cycle, so
  // the space before it is that sum, taken at the ring's width.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && i_start) begin
      assume (i_ring.size != '0 && 32'(i_ring.base) + 32'(i_ring.size) <= SEGS);
      assume (i_rotation != ROT_180);
      assume (i_walk.strips != '0 && 32'(i_walk.strips) < (1 << WALK_W));
      assume (i_walk.tiles != '0 && 32'(i_walk.tiles) < (1 << WALK_W));
      assume (i_walk.lines != '0 && 32'(i_walk.lines) <= 2 * 32'(i_walk.strips));
      assume ((32'(i_walk.line_first) + 32'(i_walk.lines) + 1) / 2 == 32'(i_walk.strips));
      assume (32'(i_ring.size) * SEG_WORDS >= 2 * TILE_WORDS * 32'(i_walk.tiles));
      assume (i_walk.tiles != 16'd1 || i_walk.head < 6'd32 || i_walk.tail < 6'd32);
    end
    if (on && !flush) begin
      assume (!i_issue || (rotated_frame && issued_r < frame_tiles &&
                           free + FILL_W'(reserve) >= FILL_W'(TILE_WORDS)));
      assume (!i_push || 32'(arrived_r) < 32'(issued_r) * TILE_WORDS);
      assume (!i_publish || 32'(published_r + 1'b1) * TILE_WORDS <= 32'(arrived_r));
    end
  end

  // Properties of the passes, each of one expression

  // A read is the walk's next tile and column, with the drops of the head
  // and tail words and the order and reversal of the words it pushes
  read_follows_walk :
  assert property (@(posedge i_clk) !on || !pick ||
      (!walk_done && addr == read_addr && words == ((drop_head || drop_tail) ? 2'd1 : 2'd2) &&
       first == ((rotation_r == ROT_90) ? !drop_head : drop_head) &&
       reverse == ((rotation_r == ROT_90) ? element_r : 2'd0)));

  // Tiles are read only after their publication and before their release
  read_published :
  assert property (@(posedge i_clk) !on || !pick || read_tile < published_r);

  read_unreleased :
  assert property (@(posedge i_clk) !on || !pick || read_tile >= released_r);

  // Tiles are released in order, by the last needed pass of their strip as
  // it reads them, or by a strip that no line needs once they are published
  release_in_last_pass :
  assert property (@(posedge i_clk) !on || retire == '0 ||
      (retire == 3'(TILE_WORDS) && ((pick && last_pass && read_tile == released_r) ||
       (!pick && release_skipped && released_r < published_r))));

  read_releases_last_pass :
  assert property (@(posedge i_clk) !on || !pick || !last_pass || retire != '0);

  // The level counts published and unreleased words, within the reservation
  // and the ring; the reservation keeps a read's tile until its release in
  // the next cycle, and the free space counts the tile issued in this cycle
  level_counts_unreleased :
  assert property (@(posedge i_clk) !on || !rotated_frame ||
      (32'(level) == (32'(published_r) - 32'(released_r)) * TILE_WORDS &&
       32'(free) + 32'(reserve) + (32'(issued_r) - 32'(released_r)) * TILE_WORDS +
       32'(release_words) == 32'(size_r) &&
       32'(level) <= 32'(size_r) - 32'(free)));

  // The walk's next tile is read within the bound once published
  read_in_time :
  assert property (@(posedge i_clk) !on || 32'(wait_r) <= WAIT_MAX);

  // Unrotated frames leave the pass idle
  unrotated_idle :
  assert property (@(posedge i_clk) !on || rotated_frame || (!ready && retire == '0 && !rotated));

  // A walk's ways: a pass that is not the strip's last, a read after the
  // ring wrapped, both word drops, a skipped strip, and a whole frame read
  // and released
  if (COVER) begin : g_cover
    first_of_two_passes :
    cover property (@(posedge i_clk) on && pick && !last_pass && tile_r != '0);

    read_after_wrap :
    cover property (@(posedge i_clk) on && pick && 32'(read_tile) * TILE_WORDS >= 32'(size_r) &&
        last_pass);

    head_word_dropped :
    cover property (@(posedge i_clk) on && pick && drop_head && rotation_r == ROT_90);

    tail_word_dropped :
    cover property (@(posedge i_clk) on && pick && drop_tail && rotation_r == ROT_270);

    strip_skipped :
    cover property (@(posedge i_clk) on && retire != '0 && !pick && released_r != '0);

    frame_released :
    cover property (@(posedge i_clk) on && rotated_frame && walk_done && 32'(strips_r) > 1 &&
        released_r == frame_tiles && level == '0);
  end

endmodule
