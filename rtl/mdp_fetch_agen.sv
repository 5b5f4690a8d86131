// Plane address generator

module mdp_fetch_agen
  import mdp_pkg::*;
#(
    parameter  bit          CHROMA      = 1'b0,
    localparam int unsigned BEAT_SHIFT  = $clog2(AXI_BEAT_BYTES),
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Only the format, geometry and surface fields of the bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_start,
    input  logic                         i_walk,
    input  logic                         i_field,
    input  logic                         i_abort,
    output logic                         o_valid,
    output logic       [BEAT_ADDR_W-1:0] o_beat_addr,
    output logic       [            2:0] o_beats,
    input  logic                         i_take,
    output logic                         o_active
);

  localparam int unsigned POS_W = COORD_W + 1;
  localparam int unsigned BYTE_W = COORD_W + 3;
  localparam int unsigned ROW_BEATS_W = BYTE_W - BEAT_SHIFT + 1;
  localparam int unsigned STEP_W_BEATS = PITCH_W - BEAT_SHIFT + 1;
  localparam int unsigned SETUP_STEPS = 7;
  localparam int unsigned TILE_SHIFT = $clog2(TILE_BYTES);
  localparam int unsigned TILE_ADDR_W = AXI_ADDR_W - TILE_SHIFT;
  localparam int unsigned TILE_BEATS_SHIFT = TILE_SHIFT - BEAT_SHIFT;

  typedef enum logic [1:0] {
    AGEN_IDLE,
    AGEN_SETUP,
    AGEN_RUN
  } agen_state_e;

  agen_state_e state_r;
  logic [2:0] step_r;

  // Frame settings latched at the start
  logic [COORD_W-1:0] src_x_r;
  logic [COORD_W-1:0] src_y_r;
  logic [COORD_W-1:0] src_w_r;
  logic [COORD_W-1:0] src_h_r;
  logic [COORD_W-1:0] crop_x_r;
  logic [COORD_W-1:0] crop_y_r;
  logic [COORD_W-1:0] crop_w_r;
  logic [COORD_W-1:0] crop_h_r;
  logic [BEAT_ADDR_W-1:0] base_beat_r;
  logic [PITCH_W-1:0] pitch_r;
  logic [2:0] unit_bytes_r;
  logic by_sample_r;
  logic field_fetch_r;
  logic parity_r;

  // Setup values
  logic [POS_W-1:0] x_end_r;
  logic [POS_W-1:0] x_last_r;
  logic [POS_W-1:0] crop_x_last_r;
  logic [POS_W-1:0] y_end_r;
  logic [POS_W-1:0] crop_y_last_r;
  logic [POS_W-1:0] unit_first_r;
  logic [POS_W-1:0] unit_last_r;
  logic [POS_W-1:0] row_first_r;
  logic [POS_W-1:0] row_last_r;
  logic [BYTE_W-1:0] byte_first_r;
  logic [BYTE_W-1:0] byte_last_r;
  logic [POS_W-1:0] rows_r;
  logic [BEAT_ADDR_W-1:0] row_offset_r;
  logic [ROW_BEATS_W-1:0] first_beat_r;
  logic [ROW_BEATS_W-1:0] row_beats_r;
  logic [STEP_W_BEATS-1:0] step_beats_r;
  logic [BEAT_ADDR_W-1:0] row_beat_r;

  // Walk
  logic [BEAT_ADDR_W-1:0] cur_r;
  logic [BEAT_ADDR_W-1:0] next_row_r;
  logic [ROW_BEATS_W-1:0] row_left_r;
  logic [POS_W-1:0] rows_left_r;

  // Strip walk of a rotated plane
  agen_state_e strip_state_r;
  logic [1:0] strip_step_r;
  logic strip_up_r;
  logic [COORD_W-1:0] strip_first_r;
  logic [COORD_W-1:0] strips_r;
  logic [COORD_W-1:0] tile_first_r;
  logic [COORD_W-1:0] tiles_r;
  logic [TILE_ADDR_W-1:0] base_tile_r;
  logic [PITCH_W-1:0] pitch_tiles_r;
  logic [TILE_ADDR_W-1:0] tile_offset_r;
  logic [TILE_ADDR_W-1:0] first_tile_r;
  logic [TILE_ADDR_W-1:0] tile_r;
  logic [TILE_ADDR_W-1:0] strip_tile_r;
  logic [COORD_W-1:0] tiles_left_r;
  logic [COORD_W-1:0] strips_left_r;
  logic [TILE_ADDR_W-1:0] tile_next;
  logic [TILE_ADDR_W-1:0] strip_next;
  logic tile_last;
  logic strip_last;

  logic plane_used;
  logic rotated;
  logic strip_walk;
  // Only the strip and tile fields of the walk are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tile_walk_t walk;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the row sizes are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fmt_size_t size;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] unit_bytes;
  logic by_sample;
  logic [2:0] to_boundary;
  logic [2:0] burst_beats;
  logic row_done;

  // Select the bytes per unit and whether units are chroma samples
  assign size = fmt_size(i_cfg.fmt);

  always_comb begin
    plane_used = 1'b1;
    by_sample  = (i_cfg.fmt == FMT_UYVY) || (i_cfg.fmt == FMT_YUY2);
    if (CHROMA) begin
      by_sample  = 1'b1;
      plane_used = (i_cfg.fmt == FMT_NV12) || (i_cfg.fmt == FMT_NV21) || (i_cfg.fmt == FMT_P010);
    end
    unit_bytes = by_sample ? size.sample_bytes : size.pixel_bytes;
  end

  assign rotated = (i_cfg.rotation == ROT_90) || (i_cfg.rotation == ROT_270);
  assign walk = i_cfg.walk[CHROMA];
  assign strip_walk = i_walk && i_cfg.owner != OWNER_NONE && i_cfg.vis && plane_used && rotated &&
      walk.strips != '0 && walk.tiles != '0;

  // Multiply a unit index by 1 to 4 bytes
  // Each item assigns and the function returns once at its end, so that every
  // item carries a line counter of its own in a coverage build.
  function automatic logic [BYTE_W-1:0] unit_to_byte(input logic [POS_W-1:0] unit,
                                                     input logic [2:0] bytes);
    logic [BYTE_W-1:0] wide;
    logic [BYTE_W-1:0] product;
    wide = BYTE_W'(unit);
    unique case (bytes)
      3'd1: product = wide;
      3'd2: product = wide << 1;
      3'd3: product = (wide << 1) + wide;
      default: product = wide << 2;
    endcase
    return product;
  endfunction

  function automatic logic [POS_W-1:0] min_pos(input logic [POS_W-1:0] a,
                                               input logic [POS_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Latch the frame and walk the setup steps
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      src_x_r <= i_cfg.src_x;
      src_y_r <= i_cfg.src_y;
      src_w_r <= i_cfg.src_w;
      src_h_r <= i_cfg.src_h;
      crop_x_r <= i_cfg.crop_x;
      crop_y_r <= i_cfg.crop_y;
      crop_w_r <= i_cfg.crop_w;
      crop_h_r <= i_cfg.crop_h;
      base_beat_r <= CHROMA ? i_cfg.base1[AXI_ADDR_W-1:BEAT_SHIFT] :
          i_cfg.base0[AXI_ADDR_W-1:BEAT_SHIFT];
      pitch_r <= CHROMA ? i_cfg.pitch1 : i_cfg.pitch0;
      unit_bytes_r <= unit_bytes;
      by_sample_r <= by_sample;
      field_fetch_r <= i_cfg.field_fetch && !CHROMA;
      parity_r <= i_field;
    end

    // Ends of the needed columns and rows
    x_end_r <= POS_W'(src_x_r) + POS_W'(src_w_r);
    x_last_r <= POS_W'(src_x_r) + POS_W'(src_w_r) - 1'b1;
    crop_x_last_r <= POS_W'(crop_x_r) + POS_W'(crop_w_r) - 1'b1;
    y_end_r <= POS_W'(src_y_r) + POS_W'(src_h_r);
    crop_y_last_r <= POS_W'(crop_y_r) + POS_W'(crop_h_r) - 1'b1;

    // Units and rows, chroma samples where the plane is subsampled
    if (by_sample_r) begin
      unit_first_r <= POS_W'(src_x_r >> 1);
      unit_last_r  <= min_pos(x_end_r >> 1, crop_x_last_r >> 1);
    end else begin
      unit_first_r <= POS_W'(src_x_r);
      unit_last_r  <= x_last_r;
    end
    if (CHROMA) begin
      row_first_r <= POS_W'(src_y_r >> 1);
    end else begin
      row_first_r <= POS_W'(src_y_r) + POS_W'(field_fetch_r && parity_r);
    end
    row_last_r <= min_pos(y_end_r >> 1, crop_y_last_r >> 1);

    // Bytes of the row and the row count
    byte_first_r <= unit_to_byte(unit_first_r, unit_bytes_r);
    byte_last_r <= unit_to_byte(unit_last_r, unit_bytes_r) + BYTE_W'(unit_bytes_r) - 1'b1;
    rows_r <= CHROMA ? (row_last_r - row_first_r + 1'b1) : POS_W'(src_h_r);

    // Beats of a row, row offset and row step
    first_beat_r <= ROW_BEATS_W'(byte_first_r >> BEAT_SHIFT);
    row_beats_r <= ROW_BEATS_W'(byte_last_r >> BEAT_SHIFT) -
        ROW_BEATS_W'(byte_first_r >> BEAT_SHIFT) + 1'b1;
    // Form the byte product at the full address width before the shift, so
    // a row far past the base keeps its upper bits
    row_offset_r <= BEAT_ADDR_W'((AXI_ADDR_W'(row_first_r) * AXI_ADDR_W'(pitch_r)) >> BEAT_SHIFT);
    step_beats_r <= field_fetch_r ? STEP_W_BEATS'(pitch_r >> (BEAT_SHIFT - 1)) :
        STEP_W_BEATS'(pitch_r >> BEAT_SHIFT);

    // First beat of the first row
    row_beat_r <= base_beat_r + row_offset_r;
  end

  // Size the next burst: up to four beats, never across 128 bytes
  assign to_boundary = 3'd4 - {1'b0, cur_r[1:0]};
  assign burst_beats = (row_left_r < ROW_BEATS_W'(to_boundary)) ? row_left_r[2:0] : to_boundary;
  assign row_done = row_left_r == ROW_BEATS_W'(burst_beats);

  // Run the setup, then one burst per take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AGEN_IDLE;
      step_r <= '0;
      cur_r <= '0;
      next_row_r <= '0;
      row_left_r <= '0;
      rows_left_r <= '0;
    end else if (i_start) begin
      state_r <= (i_walk && i_cfg.owner != OWNER_NONE && i_cfg.vis && plane_used && !rotated) ?
          AGEN_SETUP : AGEN_IDLE;
      step_r <= '0;
    end else if (i_abort) begin
      state_r <= AGEN_IDLE;
    end else begin
      unique case (state_r)
        AGEN_SETUP: begin
          step_r <= step_r + 1'b1;
          if (step_r == 3'(SETUP_STEPS - 2)) begin
            cur_r <= row_beat_r + BEAT_ADDR_W'(first_beat_r);
          end
          if (step_r == 3'(SETUP_STEPS - 1)) begin
            next_row_r <= cur_r + BEAT_ADDR_W'(step_beats_r);
            row_left_r <= row_beats_r;
            rows_left_r <= rows_r;
            state_r <= AGEN_RUN;
          end
        end
        AGEN_RUN: begin
          if (i_take) begin
            if (!row_done) begin
              cur_r <= cur_r + BEAT_ADDR_W'(burst_beats);
              row_left_r <= row_left_r - ROW_BEATS_W'(burst_beats);
            end else if (rows_left_r == POS_W'(1)) begin
              state_r <= AGEN_IDLE;
            end else begin
              cur_r <= next_row_r;
              next_row_r <= next_row_r + BEAT_ADDR_W'(step_beats_r);
              row_left_r <= row_beats_r;
              rows_left_r <= rows_left_r - 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Latch the strip walk and find its first tile
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      strip_up_r <= i_cfg.rotation == ROT_90;
      strip_first_r <= walk.strip_first;
      strips_r <= walk.strips;
      tile_first_r <= walk.tile_first;
      tiles_r <= walk.tiles;
      base_tile_r <= CHROMA ? i_cfg.base1[AXI_ADDR_W-1:TILE_SHIFT] :
          i_cfg.base0[AXI_ADDR_W-1:TILE_SHIFT];
      pitch_tiles_r <= CHROMA ? i_cfg.pitch1 : i_cfg.pitch0;
    end
    tile_offset_r <= TILE_ADDR_W'(tile_first_r) * TILE_ADDR_W'(pitch_tiles_r);
    first_tile_r  <= base_tile_r + tile_offset_r + TILE_ADDR_W'(strip_first_r);
  end

  // Step one tile row within a strip and one tile column between strips
  assign tile_next = strip_up_r ? tile_r - TILE_ADDR_W'(pitch_tiles_r) :
      tile_r + TILE_ADDR_W'(pitch_tiles_r);
  assign strip_next = strip_up_r ? strip_tile_r + 1'b1 : strip_tile_r - 1'b1;
  assign tile_last = tiles_left_r == COORD_W'(1);
  assign strip_last = strips_left_r == COORD_W'(1);

  // Run the strip setup, then one tile per take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strip_state_r <= AGEN_IDLE;
      strip_step_r <= '0;
      tile_r <= '0;
      strip_tile_r <= '0;
      tiles_left_r <= '0;
      strips_left_r <= '0;
    end else if (i_start) begin
      strip_state_r <= strip_walk ? AGEN_SETUP : AGEN_IDLE;
      strip_step_r  <= '0;
    end else if (i_abort) begin
      strip_state_r <= AGEN_IDLE;
    end else begin
      unique case (strip_state_r)
        AGEN_SETUP: begin
          strip_step_r <= strip_step_r + 1'b1;
          if (strip_step_r == 2'd2) begin
            tile_r <= first_tile_r;
            strip_tile_r <= first_tile_r;
            tiles_left_r <= tiles_r;
            strips_left_r <= strips_r;
            strip_state_r <= AGEN_RUN;
          end
        end
        AGEN_RUN: begin
          if (i_take) begin
            if (!tile_last) begin
              tile_r <= tile_next;
              tiles_left_r <= tiles_left_r - 1'b1;
            end else if (strip_last) begin
              strip_state_r <= AGEN_IDLE;
            end else begin
              tile_r <= strip_next;
              strip_tile_r <= strip_next;
              tiles_left_r <= tiles_r;
              strips_left_r <= strips_left_r - 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Offer the row walk's burst or the strip walk's tile
  always_comb begin
    if (strip_state_r == AGEN_RUN) begin
      o_valid = 1'b1;
      o_beat_addr = {tile_r, TILE_BEATS_SHIFT'(0)};
      o_beats = 3'(AXI_MAX_BEATS);
    end else begin
      o_valid = state_r == AGEN_RUN;
      o_beat_addr = cur_r;
      o_beats = burst_beats;
    end
  end

  assign o_active = (state_r != AGEN_IDLE) || (strip_state_r != AGEN_IDLE);

  take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  burst_in_128_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_beats != 3'd0) && ({1'b0, o_beat_addr[1:0]} + o_beats <= 3'd4));

  one_walk_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == AGEN_IDLE) || (strip_state_r == AGEN_IDLE));

  strip_setup_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strip_state_r == AGEN_SETUP |-> strip_step_r <= 2'd2);

  // Tiled surfaces start and step on whole tiles
  tiled_surface_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_walk && i_cfg.owner != OWNER_NONE && i_cfg.vis && plane_used && rotated |->
      (CHROMA ? i_cfg.base1[TILE_SHIFT-1:0] : i_cfg.base0[TILE_SHIFT-1:0]) == '0 &&
      walk.strips != '0 && walk.tiles != '0);

`ifndef SYNTHESIS
  // Surface window of the plane: the crop's rows from its first, up to the
  // needed bytes of the last one rounded up to a beat
  logic [63:0] window_first_row;
  logic [63:0] window_last_row;
  logic [63:0] window_end;
  logic [63:0] window_bytes;
  logic [AXI_ADDR_W-1:0] window_start;
  logic [AXI_ADDR_W-1:0] burst_offset;

  always_comb begin
    if (CHROMA) begin
      window_first_row = 64'(crop_y_r) >> 1;
      window_last_row  = (64'(crop_y_r) + 64'(crop_h_r) - 1) >> 1;
    end else begin
      window_first_row = 64'(crop_y_r);
      window_last_row  = 64'(crop_y_r) + (64'(crop_h_r) << field_fetch_r) - 1;
    end
    if (by_sample_r) begin
      window_end = (((64'(crop_x_r) + 64'(crop_w_r) - 1) >> 1) + 1) * 64'(unit_bytes_r);
    end else begin
      window_end = (64'(crop_x_r) + 64'(crop_w_r)) * 64'(unit_bytes_r);
    end
    window_bytes = (window_last_row - window_first_row) * 64'(pitch_r) +
        ((window_end + 64'(AXI_BEAT_BYTES - 1)) & ~64'(AXI_BEAT_BYTES - 1));
    window_start = {base_beat_r, BEAT_SHIFT'(0)} + AXI_ADDR_W'(window_first_row * 64'(pitch_r));
    burst_offset = {cur_r, BEAT_SHIFT'(0)} - window_start;
  end

  burst_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == AGEN_RUN |-> 64'(burst_offset) + (64'(burst_beats) << BEAT_SHIFT) <= window_bytes);

  // Window of a tiled plane: the tile columns and rows that hold the crop
  logic signed [63:0] column_min;
  logic signed [63:0] column_max;
  logic signed [63:0] row_min;
  logic signed [63:0] row_max;
  logic signed [63:0] window_tx_first;
  logic signed [63:0] window_tx_last;
  logic signed [63:0] window_ty_first;
  logic signed [63:0] window_ty_last;
  logic [2:0] tile_row_shift;

  always_comb begin
    column_min = 64'(crop_x_r);
    column_max = 64'(crop_x_r) + (64'(crop_w_r) << field_fetch_r) - 1;
    row_min = 64'(crop_y_r);
    row_max = 64'(crop_y_r) + 64'(crop_h_r) - 1;
    if (CHROMA) begin
      column_min = column_min >>> 1;
      column_max = column_max >>> 1;
      row_min = row_min >>> 1;
      row_max = row_max >>> 1;
    end
    unique case (unit_bytes_r)
      3'd1: tile_row_shift = 3'd6;
      3'd2: tile_row_shift = 3'd5;
      default: tile_row_shift = 3'd4;
    endcase
    window_tx_first = column_min >>> 1;
    window_tx_last  = column_max >>> 1;
    window_ty_first = row_min >>> tile_row_shift;
    window_ty_last  = row_max >>> tile_row_shift;
  end

  // Count strips and tiles of the walk apart from the address steps
  logic [COORD_W:0] walk_strip_r;
  logic [COORD_W:0] walk_tile_r;
  logic signed [63:0] walk_tx;
  logic signed [63:0] walk_ty;
  logic walk_last;
  logic [AXI_ADDR_W-1:0] walk_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      walk_strip_r <= '0;
      walk_tile_r  <= '0;
    end else if (strip_state_r == AGEN_RUN && i_take) begin
      if (walk_tile_r + 1'b1 == (COORD_W + 1)'(tiles_r)) begin
        walk_strip_r <= walk_strip_r + 1'b1;
        walk_tile_r  <= '0;
      end else begin
        walk_tile_r <= walk_tile_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (strip_up_r) begin
      walk_tx = 64'(strip_first_r) + 64'(walk_strip_r);
      walk_ty = 64'(tile_first_r) - 64'(walk_tile_r);
    end else begin
      walk_tx = 64'(strip_first_r) - 64'(walk_strip_r);
      walk_ty = 64'(tile_first_r) + 64'(walk_tile_r);
    end
    walk_last = walk_strip_r + 1'b1 == (COORD_W + 1)'(strips_r) &&
        walk_tile_r + 1'b1 == (COORD_W + 1)'(tiles_r);
    walk_addr = {base_tile_r, TILE_SHIFT'(0)} +
        AXI_ADDR_W'(walk_ty * 64'({pitch_tiles_r, TILE_SHIFT'(0)})) +
        AXI_ADDR_W'(walk_tx * 64'(TILE_BYTES));
  end

  // Every tile burst is a whole tile of the plane's window
  tile_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strip_state_r == AGEN_RUN |-> o_beats == 3'(AXI_MAX_BEATS) &&
      o_beat_addr[TILE_BEATS_SHIFT-1:0] == '0 && walk_tx >= window_tx_first &&
      walk_tx <= window_tx_last && walk_ty >= window_ty_first && walk_ty <= window_ty_last);

  // Tiles come strip by strip, each tile once, at the tile's address
  tile_in_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strip_state_r == AGEN_RUN |-> walk_strip_r < (COORD_W + 1)'(strips_r) &&
      walk_tile_r < (COORD_W + 1)'(tiles_r) && {o_beat_addr, BEAT_SHIFT'(0)} == walk_addr);

  // The walk ends after its last tile, and not before
  walk_ends_after_last_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strip_state_r == AGEN_RUN && i_take && walk_last && !i_start && !i_abort |=>
      strip_state_r == AGEN_IDLE);

  walk_runs_to_last_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strip_state_r == AGEN_RUN && !(i_take && walk_last) && !i_start && !i_abort |=>
      strip_state_r == AGEN_RUN);
`endif

endmodule
