// Pass sequencer of one rotated plane

module mdp_pbuf_pass
  import mdp_pkg::*;
#(
    // Plane 1 (chroma) of its layer
    parameter bit          CHROMA = 1'b0,
    // Widths of the ring and of the walk's counts; the formal proof shrinks them
    parameter int unsigned ADDR_W = PBUF_WORD_AW,
    parameter int unsigned FILL_W = $clog2(PBUF_WORDS + 1),
    parameter int unsigned WALK_W = COORD_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rot_e                    i_rotation,
    input  fmt_e                    i_fmt,
    input  logic                    i_field_fetch,
    // The walk's first strip and tile only place the fetch's bursts
    /* verilator lint_off UNUSEDSIGNAL */
    input  tile_walk_t              i_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_field,
    input  logic                    i_load,
    input  logic                    i_flush,
    input  logic       [ADDR_W-1:0] i_base,
    input  logic       [FILL_W-1:0] i_size,
    input  logic       [FILL_W-1:0] i_level,
    input  logic                    i_pick,
    output logic                    o_rotated,
    output logic                    o_ready,
    output logic       [ADDR_W-1:0] o_addr,
    output logic       [       1:0] o_words,
    output logic                    o_first,
    output logic       [       1:0] o_reverse,
    output logic       [       2:0] o_retire,
    output logic       [       2:0] o_release,
    output logic                    o_waiting
);

  localparam logic [FILL_W-1:0] TILE_WORDS = FILL_W'(TILE_BYTES / AXI_BEAT_BYTES);
  localparam int unsigned WORD_BYTES = AXI_BEAT_BYTES;

  typedef enum logic [2:0] {
    PASS_IDLE  = 3'd0,
    PASS_ENTER = 3'd1,
    PASS_READ  = 3'd2,
    PASS_SKIP  = 3'd3,
    PASS_DONE  = 3'd4
  } pass_state_e;

  // Element size codes of the reversal, none for 270 degrees
  localparam logic [1:0] REVERSE_NONE = 2'd0;
  localparam logic [1:0] REVERSE_1 = 2'd1;
  localparam logic [1:0] REVERSE_2 = 2'd2;
  localparam logic [1:0] REVERSE_4 = 2'd3;

  // Settings taken at the layer's start
  logic                     rotated_r;
  logic                     turn90_r;
  logic        [       1:0] reverse_r;
  logic                     odd_needed_r;
  logic                     field_fetch_r;
  logic        [WALK_W-1:0] strips_r;
  logic        [WALK_W-1:0] tiles_last_r;
  logic                     line_first_r;
  logic        [  WALK_W:0] line_end_r;
  logic                     drop_head_r;
  logic                     drop_tail_r;

  // Walk state
  pass_state_e              state_r;
  logic        [WALK_W-1:0] strip_r;
  logic        [WALK_W-1:0] tiles_left_r;
  logic                     first_tile_r;
  logic                     odd_r;
  logic                     second_r;
  logic                     last_r;
  logic                     final_strip_r;
  logic        [FILL_W-1:0] strip_base_r;
  logic        [FILL_W-1:0] tile_offset_r;
  logic        [FILL_W-1:0] need_r;
  logic                     tile_ready_r;
  logic                     acted_r;
  logic        [ADDR_W-1:0] addr_r;
  logic        [       2:0] release_r;

  logic                     load_rotated;
  logic                     skip;
  logic                     step;
  logic                     tile_last;
  logic                     drop_first;
  logic                     drop_last;
  logic        [FILL_W-1:0] tile_offset_next;
  logic        [  WALK_W:0] line_even;
  logic                     even_in;
  logic                     odd_in;
  logic                     even_needed;
  logic                     odd_needed;
  logic                     column;
  // Only the element sizes are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fmt_size_t                size;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       1:0] element_code;

  assign load_rotated = (i_rotation == ROT_90) || (i_rotation == ROT_270);

  // Reverse by the element size of the plane's tiles
  assign size = fmt_size(i_fmt);

  always_comb begin
    unique case (size.element_log[CHROMA])
      2'd0: element_code = REVERSE_1;
      2'd1: element_code = REVERSE_2;
      default: element_code = REVERSE_4;
    endcase
  end

  // Take the walk at the layer's start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotated_r <= 1'b0;
      turn90_r <= 1'b0;
      reverse_r <= REVERSE_NONE;
      odd_needed_r <= 1'b0;
      field_fetch_r <= 1'b0;
      strips_r <= '0;
      tiles_last_r <= '0;
      line_first_r <= 1'b0;
      line_end_r <= '0;
      drop_head_r <= 1'b0;
      drop_tail_r <= 1'b0;
    end else if (i_load) begin
      rotated_r <= load_rotated;
      turn90_r <= i_rotation == ROT_90;
      reverse_r <= (i_rotation == ROT_90) ? element_code : REVERSE_NONE;
      odd_needed_r <= i_field ^ i_walk.line_first;
      field_fetch_r <= i_field_fetch;
      strips_r <= WALK_W'(i_walk.strips);
      tiles_last_r <= WALK_W'(i_walk.tiles) - 1'b1;
      line_first_r <= i_walk.line_first;
      line_end_r <= (WALK_W + 1)'(i_walk.lines) + (WALK_W + 1)'(i_walk.line_first);
      drop_head_r <= i_walk.head >= TILE_OFFSET_W'(WORD_BYTES);
      drop_tail_r <= i_walk.tail >= TILE_OFFSET_W'(WORD_BYTES);
    end
  end

  // Find the needed columns of the strip being entered
  // Walk positions 2s and 2s + 1 belong to strip s. With FIELD_FETCH the
  // needed lines alternate, so every strip needs the same one of its columns.
  assign line_even = {strip_r, 1'b0};
  assign even_in = !(strip_r == '0 && line_first_r) && (line_even < line_end_r);
  assign odd_in = (line_even + 1'b1) < line_end_r;
  assign even_needed = even_in && (!field_fetch_r || !odd_needed_r);
  assign odd_needed = odd_in && (!field_fetch_r || odd_needed_r);

  // Act on a published tile: read it in a pass or release it in a skip
  assign skip = (state_r == PASS_SKIP) && tile_ready_r && !acted_r && !i_flush;
  assign step = (i_pick && (state_r == PASS_READ)) || skip;
  assign tile_last = tiles_left_r == '0;
  assign tile_offset_next = (tile_offset_r + TILE_WORDS == i_size) ? '0 :
      tile_offset_r + TILE_WORDS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= PASS_IDLE;
      if (i_rst_n && (i_load ? load_rotated : rotated_r)) begin
        state_r <= PASS_ENTER;
      end
      strip_r <= '0;
      tiles_left_r <= '0;
      first_tile_r <= 1'b0;
      odd_r <= 1'b0;
      second_r <= 1'b0;
      last_r <= 1'b0;
      final_strip_r <= 1'b0;
      strip_base_r <= '0;
      tile_offset_r <= '0;
      need_r <= TILE_WORDS;
      acted_r <= 1'b0;
      release_r <= '0;
    end else begin
      acted_r   <= step;
      release_r <= skip ? 3'(TILE_WORDS) : 3'd0;
      unique case (state_r)
        PASS_ENTER: begin
          // Start the strip's first pass, or skip a strip that no line needs
          tiles_left_r  <= tiles_last_r;
          first_tile_r  <= 1'b1;
          final_strip_r <= strip_r + 1'b1 == strips_r;
          if (strip_r == strips_r) begin
            state_r <= PASS_DONE;
          end else if (even_needed) begin
            state_r <= PASS_READ;
            odd_r <= 1'b0;
            second_r <= odd_needed;
            last_r <= !odd_needed;
          end else if (odd_needed) begin
            state_r <= PASS_READ;
            odd_r <= 1'b1;
            second_r <= 1'b0;
            last_r <= 1'b1;
          end else begin
            state_r <= PASS_SKIP;
            last_r  <= 1'b1;
          end
        end
        PASS_READ, PASS_SKIP: begin
          if (step) begin
            first_tile_r <= 1'b0;
            if (!tile_last) begin
              tiles_left_r  <= tiles_left_r - 1'b1;
              tile_offset_r <= tile_offset_next;
              if (!last_r) begin
                need_r <= need_r + TILE_WORDS;
              end
            end else if (second_r) begin
              // Read the strip again for its second column
              tiles_left_r <= tiles_last_r;
              first_tile_r <= 1'b1;
              tile_offset_r <= strip_base_r;
              odd_r <= 1'b1;
              second_r <= 1'b0;
              last_r <= 1'b1;
              need_r <= TILE_WORDS;
            end else begin
              // Enter the next strip, which follows the last tile in the ring
              state_r <= PASS_ENTER;
              strip_r <= strip_r + 1'b1;
              strip_base_r <= tile_offset_next;
              tile_offset_r <= tile_offset_next;
              need_r <= TILE_WORDS;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Judge the next tile and form its address a cycle ahead
  // Both are stale in the cycle after a step, which is why a step is never
  // followed by another one at once.
  assign column = odd_r ^ !turn90_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tile_ready_r <= 1'b0;
    end else begin
      tile_ready_r <= ((state_r == PASS_READ) || (state_r == PASS_SKIP)) && (i_level >= need_r);
    end
    addr_r <= i_base + ADDR_W'(tile_offset_r) + ADDR_W'({column, 1'b0});
  end

  // Drop the head word in a pass's first tile and the tail word in its last
  assign drop_first = drop_head_r && first_tile_r;
  assign drop_last = drop_tail_r && tile_last;

  assign o_rotated = rotated_r;
  assign o_ready = (state_r == PASS_READ) && tile_ready_r && !acted_r;
  assign o_addr = addr_r;
  assign o_words = (drop_first || drop_last) ? 2'd1 : 2'd2;
  assign o_first = turn90_r ^ drop_first;
  assign o_reverse = reverse_r;
  assign o_retire = (step && last_r) ? 3'(TILE_WORDS) : 3'd0;
  assign o_release = release_r;
  assign o_waiting = ((state_r == PASS_READ) || (state_r == PASS_SKIP && !final_strip_r) ||
                      (state_r == PASS_ENTER && strip_r != strips_r &&
                       (even_needed || odd_needed || strip_r + 1'b1 != strips_r))) &&
      (i_level < need_r);

  pick_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> o_ready);

  one_drop_per_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == PASS_READ) |-> !(drop_first && drop_last));

  tile_published_at_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> i_level >= need_r);

  need_within_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == PASS_READ) || (state_r == PASS_SKIP)) |-> need_r >= TILE_WORDS &&
      need_r <= i_size);

  tile_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != PASS_IDLE && i_size != '0) |-> tile_offset_r < i_size &&
      strip_base_r < i_size);

`ifndef SYNTHESIS
  // The passes as the formal proof pbuf_pass states them.
  // A reference walks the needed lines in line order: line i is needed
  // without FIELD_FETCH or when i has the field's parity, its walk position
  // w = line_first + i lies in strip w / 2, and its pass reads every tile of
  // that strip. Tiles are counted from the frame's first; the published ones
  // are those released and those the level holds.
  int ref_lines;
  int ref_line_first;
  int ref_tiles;
  int ref_strips;
  int ref_step;
  int ref_parity;
  bit ref_turn90;
  bit ref_head;
  bit ref_tail;
  int ref_line;
  int ref_tile;
  int ref_released;
  int ref_position;
  int ref_strip;
  int ref_read_tile;
  int ref_published;
  logic [FILL_W-1:0] ref_offset;
  bit ref_last_pass;
  bit ref_done;
  bit ref_skipped;
  logic [ADDR_W-1:0] ref_addr;
  logic [1:0] ref_words;
  logic ref_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_lines  <= 0;
      ref_tiles  <= 1;
      ref_strips <= 0;
    end else if (i_load) begin
      ref_lines <= int'(i_walk.lines);
      ref_line_first <= int'(i_walk.line_first);
      ref_tiles <= (i_walk.tiles == '0) ? 1 : int'(i_walk.tiles);
      ref_strips <= int'(i_walk.strips);
      ref_step <= i_field_fetch ? 2 : 1;
      ref_parity <= i_field_fetch ? int'(i_field) : 0;
      ref_turn90 <= i_rotation == ROT_90;
      ref_head <= int'(i_walk.head) >= WORD_BYTES;
      ref_tail <= int'(i_walk.tail) >= WORD_BYTES;
    end
    if (!i_rst_n || i_flush) begin
      ref_line <= (i_load ? (i_field_fetch ? int'(i_field) : 0) : ref_parity);
      ref_tile <= 0;
      ref_released <= 0;
    end else begin
      if (o_retire != '0) begin
        ref_released <= ref_released + 1;
      end
      if (i_pick) begin
        if (ref_tile + 1 == ref_tiles) begin
          ref_tile <= 0;
          ref_line <= ref_line + ref_step;
        end else begin
          ref_tile <= ref_tile + 1;
        end
      end
    end
  end

  // Read of the walk's next line and tile, and the strip of the next release
  always_comb begin
    ref_done = ref_line >= ref_lines;
    ref_position = ref_line_first + ref_line;
    ref_strip = ref_position / 2;
    ref_read_tile = ref_strip * ref_tiles + ref_tile;
    ref_published = ref_released + int'(i_level) / int'(TILE_WORDS);
    ref_last_pass = (ref_line + ref_step >= ref_lines) ||
        ((ref_line_first + ref_line + ref_step) / 2 != ref_strip);
    ref_offset = (i_size == '0) ? '0 : FILL_W'((ref_read_tile * int'(TILE_WORDS)) % int'(i_size));
    ref_addr = i_base + ADDR_W'(ref_offset) +
        ADDR_W'(2 * ((ref_turn90 ? ref_position : ref_position + 1) % 2));
    ref_words = ((ref_head && ref_tile == 0) || (ref_tail && ref_tile + 1 == ref_tiles)) ? 2'd1 :
        2'd2;
    ref_first = ref_turn90 ? !(ref_head && ref_tile == 0) : (ref_head && ref_tile == 0);
    ref_skipped = 1'b1;
    for (int k = 0; k < 2; k++) begin
      int line;
      line = 2 * (ref_released / ref_tiles) + k - ref_line_first;
      if (line >= 0 && line < ref_lines && (ref_step == 1 || line % 2 == ref_parity)) begin
        ref_skipped = 1'b0;
      end
    end
  end

  // A read is the walk's next tile and column, with its drops and word order
  read_follows_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |-> !ref_done && o_addr == ref_addr && o_words == ref_words && o_first == ref_first);

  // Tiles are read only after their publication and before their release
  read_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> ref_read_tile < ref_published);

  read_unreleased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> ref_read_tile >= ref_released);

  // Tiles are released in order, by the last needed pass of their strip as
  // it reads them, or by a strip that no line needs once they are published
  release_in_last_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire != '0 |-> o_retire == 3'(TILE_WORDS) &&
      ((i_pick && ref_last_pass && ref_read_tile == ref_released) ||
       (!i_pick && ref_skipped && ref_released < ref_published &&
        ref_released < ref_strips * ref_tiles)));

  read_releases_last_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick && ref_last_pass |-> o_retire != '0);

  // The walk's next tile is offered within two cycles a tile of a skipped
  // strip and the entries of two strips once it is published
  int ref_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || o_ready || !rotated_r || ref_done ||
        ref_read_tile >= ref_published) begin
      ref_wait <= 0;
    end else begin
      ref_wait <= ref_wait + 1;
    end
  end

  read_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_wait <= 2 * ref_tiles + 4);
`endif

endmodule
