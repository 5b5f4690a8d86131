// Rotated image and strip walk of a layer

module mdp_regs_check_rot
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
#(
    parameter int unsigned X_W = COORD_W + 2,
    localparam int unsigned COLS_W = COORD_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the format, crop, surface and ring fields of the bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_cfg_t                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_used0,
    input  logic                      i_used1,
    input  logic                      i_walk,
    input  logic                      i_vis,
    input  logic signed [    X_W-1:0] i_src_x,
    input  logic        [COORD_W-1:0] i_src_y,
    input  logic        [    X_W-1:0] i_src_w,
    input  logic        [COORD_W-1:0] i_src_h,
    output logic                      o_rotated,
    output logic        [ COLS_W-1:0] o_cols,
    output logic        [COORD_W-1:0] o_vcrop_x,
    output logic        [COORD_W-1:0] o_vcrop_y,
    output logic        [COORD_W-1:0] o_vcrop_w,
    output logic        [COORD_W-1:0] o_vcrop_h,
    output logic        [    X_W-1:0] o_pass_pixels,
    output tile_walk_t  [        1:0] o_walk,
    output logic                      o_fail_pitch,
    output logic                      o_fail_rotation,
    output logic                      o_fail_strips
);

  // Signed positions on the surface and in the rotated image
  localparam int unsigned POS_W = COORD_W + 4;
  localparam int unsigned STAGES = 3;
  localparam logic signed [POS_W-1:0] POS_ONE = POS_W'(1);

  logic rot90;
  // Only the tile shape is used here
  /* verilator lint_off UNUSEDSIGNAL */
  fmt_size_t size;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0] stage_r;

  // Crop corners and walk origins
  logic signed [POS_W-1:0] bottom_r;
  logic signed [POS_W-1:0] right_r;
  logic signed [POS_W-1:0] view_bottom_r;
  logic signed [POS_W-1:0] view_right_r;
  logic signed [POS_W-1:0] col_base_r[2];
  logic signed [POS_W-1:0] row_base_r[2];
  logic signed [POS_W-1:0] chroma_line_limit_r;
  logic signed [POS_W-1:0] chroma_sample_limit_r;
  logic fail_pitch_r;

  // Lines and sample positions of each plane
  logic [1:0] keep_r;
  logic signed [POS_W-1:0] line_first_r;
  logic signed [POS_W-1:0] line_last_r;
  logic signed [POS_W-1:0] sample_first_r;
  logic signed [POS_W-1:0] sample_last_r;
  logic [COORD_W-1:0] lines0_r;
  logic signed [POS_W-1:0] chroma_line_first_r;
  logic signed [POS_W-1:0] chroma_line_end_r;
  logic signed [POS_W-1:0] chroma_line_last_r;
  logic signed [POS_W-1:0] chroma_sample_first_r;
  logic signed [POS_W-1:0] chroma_sample_end_r;
  logic signed [POS_W-1:0] chroma_sample_last_r;
  logic signed [POS_W-1:0] col_first_r[2];
  logic signed [POS_W-1:0] col_last_r[2];
  logic signed [POS_W-1:0] row_first_r[2];
  logic signed [POS_W-1:0] row_last_r[2];
  logic [COORD_W-1:0] lines_r[2];
  tile_walk_t [1:0] walk_r;
  logic [X_W-1:0] pass_pixels_r;
  logic fail_strips_r;

  // Place a line on a column of the plane, and a sample position on a row
  function automatic logic signed [POS_W-1:0] place_col(input logic rot90_in,
                                                        input logic signed [POS_W-1:0] base,
                                                        input logic signed [POS_W-1:0] line);
    return rot90_in ? base + line : base - line;
  endfunction

  function automatic logic signed [POS_W-1:0] place_row(input logic rot90_in,
                                                        input logic signed [POS_W-1:0] base,
                                                        input logic signed [POS_W-1:0] sample);
    return rot90_in ? base - sample : base + sample;
  endfunction

  // Walk the strips of one plane from its first and last columns and rows
  // An empty range, possible only for a layer that breaks the scale rule,
  // walks no strip and no tile.
  function automatic tile_walk_t walk_of(
      input logic rot90_in, input logic [ELEMENT_LOG_W-1:0] elog,
      input logic [TILE_ROW_LOG_W-1:0] tlog, input logic signed [POS_W-1:0] col_first,
      input logic signed [POS_W-1:0] col_last, input logic signed [POS_W-1:0] row_first,
      input logic signed [POS_W-1:0] row_last, input logic [COORD_W-1:0] lines);
    tile_walk_t walk;
    logic signed [POS_W-1:0] strip_first;
    logic signed [POS_W-1:0] strip_last;
    logic signed [POS_W-1:0] tile_first;
    logic signed [POS_W-1:0] tile_last;
    logic signed [POS_W-1:0] strips;
    logic signed [POS_W-1:0] tiles;
    strip_first = col_first >>> 1;
    strip_last = col_last >>> 1;
    tile_first = row_first >>> tlog;
    tile_last = row_last >>> tlog;
    strips = (rot90_in ? strip_last - strip_first : strip_first - strip_last) + POS_ONE;
    tiles = (rot90_in ? tile_first - tile_last : tile_last - tile_first) + POS_ONE;
    walk.strip_first = COORD_W'(strip_first);
    walk.strips = strips[POS_W-1] ? '0 : COORD_W'(strips);
    walk.tile_first = COORD_W'(tile_first);
    walk.tiles = tiles[POS_W-1] ? '0 : COORD_W'(tiles);
    walk.line_first = rot90_in ? col_first[0] : !col_first[0];
    walk.lines = lines;
    walk.head = rot90_in ? TILE_OFFSET_W'(~row_first << elog) : TILE_OFFSET_W'(row_first << elog);
    walk.tail = rot90_in ? TILE_OFFSET_W'(row_last << elog) : TILE_OFFSET_W'(~row_last << elog);
    return walk;
  endfunction

  // Decode the rotation and the tile shape
  assign o_rotated = (i_cfg.rotation == ROT_90) || (i_cfg.rotation == ROT_270);
  assign rot90 = i_cfg.rotation == ROT_90;
  assign size = fmt_size(i_cfg.fmt);

  // Find the rotated crop
  // Its offsets are the parities of the rounded corners, so no adder is needed.
  assign o_cols = (o_rotated && i_cfg.field_fetch) ? {i_cfg.crop_w, 1'b0} : COLS_W'(i_cfg.crop_w);

  always_comb begin
    o_vcrop_x = i_cfg.crop_x;
    o_vcrop_y = i_cfg.crop_y;
    o_vcrop_w = i_cfg.crop_w;
    o_vcrop_h = i_cfg.crop_h;
    if (o_rotated) begin
      o_vcrop_w = i_cfg.crop_h;
      o_vcrop_h = i_cfg.crop_w;
      if (rot90) begin
        o_vcrop_x = COORD_W'(i_cfg.crop_y[0] ^ i_cfg.crop_h[0]);
        o_vcrop_y = COORD_W'(i_cfg.crop_x[0]);
      end else begin
        o_vcrop_x = COORD_W'(i_cfg.crop_y[0]);
        o_vcrop_y = COORD_W'(i_cfg.crop_x[0] ^ o_cols[0]);
      end
    end
  end

  // Find the crop corners
  // These follow the latched layer and settle in its first two steps.
  always_ff @(posedge i_clk) begin
    bottom_r <= POS_W'(i_cfg.crop_y) + POS_W'(i_cfg.crop_h) - POS_ONE;
    right_r <= POS_W'(i_cfg.crop_x) + POS_W'(o_cols) - POS_ONE;
    view_bottom_r <= POS_W'(o_vcrop_y) + POS_W'(o_vcrop_h) - POS_ONE;
    view_right_r <= POS_W'(o_vcrop_x) + POS_W'(o_vcrop_w) - POS_ONE;
  end

  // Find the walk origins of each plane
  always_ff @(posedge i_clk) begin
    if (rot90) begin
      col_base_r[0] <= POS_W'({i_cfg.crop_x[COORD_W-1:1], 1'b0});
      col_base_r[1] <= POS_W'(i_cfg.crop_x[COORD_W-1:1]);
      row_base_r[0] <= bottom_r | POS_ONE;
      row_base_r[1] <= (bottom_r | POS_ONE) >>> 1;
    end else begin
      col_base_r[0] <= right_r | POS_ONE;
      col_base_r[1] <= (right_r | POS_ONE) >>> 1;
      row_base_r[0] <= POS_W'({i_cfg.crop_y[COORD_W-1:1], 1'b0});
      row_base_r[1] <= POS_W'(i_cfg.crop_y[COORD_W-1:1]);
    end
    chroma_line_limit_r   <= view_bottom_r >>> 1;
    chroma_sample_limit_r <= view_right_r >>> 1;
  end

  // Check that the pitch holds the tiles up to the crop's last column
  always_ff @(posedge i_clk) begin
    fail_pitch_r <= (i_used0 && ((right_r >>> 1) >= signed'(POS_W'(i_cfg.pitch0)))) ||
        (i_used1 && ((right_r >>> 2) >= signed'(POS_W'(i_cfg.pitch1))));
  end

  assign o_fail_pitch = fail_pitch_r;
  assign o_fail_rotation = (i_cfg.rotation == ROT_180) || (o_rotated &&
      ((i_cfg.fmt == FMT_RGB888) || (i_cfg.fmt == FMT_UYVY) || (i_cfg.fmt == FMT_YUY2)));

  // Advance the walk stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_walk};
    end
  end

  // Find the last line and sample position of each plane
  always_ff @(posedge i_clk) begin
    if (i_walk) begin
      keep_r[0] <= o_rotated && size.tiled && i_used0 && i_vis;
      keep_r[1] <= o_rotated && size.tiled && i_used1 && i_vis;
      lines0_r <= i_cfg.field_fetch ? {i_src_h[COORD_W-2:0], 1'b0} : i_src_h;
      line_first_r <= POS_W'(i_src_y);
      line_last_r <= POS_W'(i_src_y) + POS_W'(i_cfg.field_fetch ? {i_src_h, 1'b0} : {1'b0, i_src_h}) -
          POS_ONE;
      sample_first_r <= POS_W'(i_src_x);
      sample_last_r <= POS_W'(i_src_x) + POS_W'(i_src_w) - POS_ONE;
      chroma_line_first_r <= POS_W'(i_src_y >> 1);
      chroma_line_end_r <= (POS_W'(i_src_y) + POS_W'(i_src_h)) >>> 1;
      chroma_sample_first_r <= POS_W'(i_src_x) >>> 1;
      chroma_sample_end_r <= (POS_W'(i_src_x) + POS_W'(i_src_w)) >>> 1;
    end
  end

  // Place the luma lines and clamp the chroma ends to the crop
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      col_first_r[0] <= place_col(rot90, col_base_r[0], line_first_r);
      col_last_r[0] <= place_col(rot90, col_base_r[0], line_last_r);
      row_first_r[0] <= place_row(rot90, row_base_r[0], sample_first_r);
      row_last_r[0] <= place_row(rot90, row_base_r[0], sample_last_r);
      lines_r[0] <= lines0_r;
      chroma_line_last_r <= (chroma_line_end_r < chroma_line_limit_r) ? chroma_line_end_r :
          chroma_line_limit_r;
      chroma_sample_last_r <= (chroma_sample_end_r < chroma_sample_limit_r) ?
          chroma_sample_end_r : chroma_sample_limit_r;
    end
  end

  // Place the chroma lines and walk plane 0
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      col_first_r[1] <= place_col(rot90, col_base_r[1], chroma_line_first_r);
      col_last_r[1] <= place_col(rot90, col_base_r[1], chroma_line_last_r);
      row_first_r[1] <= place_row(rot90, row_base_r[1], chroma_sample_first_r);
      row_last_r[1] <= place_row(rot90, row_base_r[1], chroma_sample_last_r);
      lines_r[1] <= COORD_W'(chroma_line_last_r - chroma_line_first_r + POS_ONE);
      walk_r[0] <= keep_r[0] ? walk_of(
          rot90,
          size.element_log[0],
          size.tile_row_log[0],
          col_first_r[0],
          col_last_r[0],
          row_first_r[0],
          row_last_r[0],
          lines_r[0]
      ) : '0;
    end
  end

  // Walk plane 1
  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      walk_r[1] <= keep_r[1] ? walk_of(
          rot90,
          size.element_log[1],
          size.tile_row_log[1],
          col_first_r[1],
          col_last_r[1],
          row_first_r[1],
          row_last_r[1],
          lines_r[1]
      ) : '0;
    end
  end

  // Count the pixels of a pass and check that each ring holds two strips
  // These follow the walk and settle one cycle after its last stage.
  always_ff @(posedge i_clk) begin
    pass_pixels_r <= X_W'(walk_r[0].tiles) << size.tile_row_log[0];
    fail_strips_r <= (walk_r[0].tiles > COORD_W'({i_cfg.ring[0].size, 3'b000})) ||
        (walk_r[1].tiles > COORD_W'({i_cfg.ring[1].size, 3'b000}));
  end

  assign o_walk = walk_r;
  assign o_pass_pixels = pass_pixels_r;
  assign o_fail_strips = fail_strips_r;

  check_rot_stages_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({stage_r, i_walk}));

  // A restart of the checker can load another bank while a walk is in flight,
  // so the walk is judged by the decision taken at its own start
  check_rot_walk_only_rotated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[STAGES-1] && !keep_r[0] && !keep_r[1] |=> (walk_r == '0));

endmodule
