// Write-back packer and burst builder

module mdp_wb_pack
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  fmt_e                       i_fmt,
    input  logic      [   COORD_W-1:0] i_w,
    input  logic                       i_interlaced,
    // Bases and pitches are multiples of 32, so their low bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [AXI_ADDR_W-1:0] i_base0,
    input  logic      [AXI_ADDR_W-1:0] i_base1,
    input  logic      [   PITCH_W-1:0] i_pitch0,
    input  logic      [   PITCH_W-1:0] i_pitch1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_valid,
    output logic                       o_ready,
    // Rows are tracked by their ends
    /* verilator lint_off UNUSEDSIGNAL */
    input  wb_pair_t                   i_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_alloc_en,
    input  logic                       i_room,
    input  logic      [WB_FIFO_AW-1:0] i_alloc_slot,
    output logic                       o_alloc,
    output logic                       o_alloc_plane,
    output wb_burst_t                  o_alloc_burst,
    output logic                       o_write,
    output logic                       o_write_plane,
    output logic      [WB_FIFO_AW-1:0] o_write_slot,
    output wb_word_t                   o_write_word,
    output logic                       o_done
);

  localparam int unsigned PLANES = 2;
  localparam int unsigned CHUNK_BYTES = 8;
  localparam int unsigned LANE_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PITCH_WORDS_W = PITCH_W - LANE_W + 1;

  typedef logic [CHUNK_BYTES-1:0][7:0] chunk_t;

  // Row sizes of the frame
  logic [WB_ROW_BYTES_W-1:0] width_r;
  logic [WB_ROW_BYTES_W-1:0] pairs2_r;
  logic [WB_ROW_BYTES_W-1:0] row_bytes_r[PLANES];
  logic [WB_ROW_WORDS_W-1:0] row_words_r[PLANES];
  logic [PITCH_WORDS_W-1:0] row_step_r[PLANES];
  logic [1:0] fields_left_r;
  logic two_plane;

  // Beat taken and its chunks
  logic take;
  logic [PLANES-1:0] plane_on;
  logic [PLANES-1:0] ends_word;
  chunk_t chunk[PLANES];
  logic [3:0] count[PLANES];
  logic [3:0] size[PLANES];

  // Per-plane state
  logic [LANE_W-1:0] lane_r[PLANES];
  logic [AXI_DATA_W-1:0] data_r[PLANES];
  logic [AXI_STRB_W-1:0] strb_r[PLANES];
  logic [WB_ROW_WORDS_W-1:0] index_r[PLANES];
  logic [WB_WORD_ADDR_W-1:0] addr_r[PLANES];
  logic [WB_WORD_ADDR_W-1:0] row_addr_r[PLANES];
  logic [WB_FIFO_AW-1:0] slot_r[PLANES];

  // Words waiting for the FIFO
  logic [PLANES-1:0] wr_valid_r;
  logic [PLANES-1:0] wr_first_r;
  logic [PLANES-1:0] wr_close_r;
  logic [WB_BEAT_INDEX_W-1:0] wr_len_r[PLANES];
  logic [WB_WORD_ADDR_W-1:0] wr_addr_r[PLANES];
  logic [AXI_DATA_W-1:0] wr_data_r[PLANES];
  logic [AXI_STRB_W-1:0] wr_strb_r[PLANES];
  logic [PLANES-1:0] can_write;
  logic [PLANES-1:0] grant;

  // Size the rows
  // A 4:2:2 row and a chroma row hold whole pairs, so an odd width is rounded
  // up to the next pair.
  assign two_plane = wb_chroma(i_fmt) == WB_CHROMA_420;

  always_ff @(posedge i_clk) begin
    width_r  <= WB_ROW_BYTES_W'(i_w);
    pairs2_r <= WB_ROW_BYTES_W'(i_w) + WB_ROW_BYTES_W'(i_w[0]);
    case (i_fmt)
      FMT_ARGB8888: row_bytes_r[0] <= width_r << 2;
      FMT_RGB565, FMT_P010: row_bytes_r[0] <= width_r << 1;
      FMT_UYVY, FMT_YUY2: row_bytes_r[0] <= pairs2_r << 1;
      default: row_bytes_r[0] <= width_r;
    endcase
    row_bytes_r[1] <= (i_fmt == FMT_P010) ? pairs2_r << 1 : pairs2_r;
    for (int p = 0; p < PLANES; p++) begin
      row_words_r[p] <= WB_ROW_WORDS_W'((row_bytes_r[p] + WB_ROW_BYTES_W'(AXI_BEAT_BYTES - 1)) >> LANE_W);
    end
    row_step_r[0] <= i_interlaced ? PITCH_WORDS_W'(i_pitch0[PITCH_W-1:LANE_W]) << 1 :
        PITCH_WORDS_W'(i_pitch0[PITCH_W-1:LANE_W]);
    row_step_r[1] <= i_interlaced ? PITCH_WORDS_W'(i_pitch1[PITCH_W-1:LANE_W]) << 1 :
        PITCH_WORDS_W'(i_pitch1[PITCH_W-1:LANE_W]);
  end

  // Lay out the bytes of a pair
  always_comb begin
    logic [ 7:0] y0;
    logic [ 7:0] y1;
    logic [ 7:0] cb;
    logic [ 7:0] cr;
    logic [15:0] rgb0;
    logic [15:0] rgb1;
    logic [15:0] wide0;
    logic [15:0] wide1;
    logic [15:0] wide_cb;
    logic [15:0] wide_cr;

    y0 = i_pair.pix[0].c1[COMP_W-1-:8];
    y1 = i_pair.pv[1] ? i_pair.pix[1].c1[COMP_W-1-:8] : y0;
    cb = i_pair.cb[COMP_W-1-:8];
    cr = i_pair.cr[COMP_W-1-:8];
    rgb0 = {
      i_pair.pix[0].c0[COMP_W-1-:5], i_pair.pix[0].c1[COMP_W-1-:6], i_pair.pix[0].c2[COMP_W-1-:5]
    };
    rgb1 = {
      i_pair.pix[1].c0[COMP_W-1-:5], i_pair.pix[1].c1[COMP_W-1-:6], i_pair.pix[1].c2[COMP_W-1-:5]
    };
    wide0 = {i_pair.pix[0].c1[COMP_W-1-:10], 6'd0};
    wide1 = {i_pair.pix[1].c1[COMP_W-1-:10], 6'd0};
    wide_cb = {i_pair.cb[COMP_W-1-:10], 6'd0};
    wide_cr = {i_pair.cr[COMP_W-1-:10], 6'd0};

    chunk[0] = '0;
    chunk[1] = '0;
    size[0] = 4'd4;
    size[1] = 4'd2;
    count[0] = 4'd4;
    count[1] = 4'd2;
    case (i_fmt)
      FMT_ARGB8888: begin
        chunk[0] = {
          i_pair.pix[1].a[COMP_W-1-:8],
          i_pair.pix[1].c0[COMP_W-1-:8],
          i_pair.pix[1].c1[COMP_W-1-:8],
          i_pair.pix[1].c2[COMP_W-1-:8],
          i_pair.pix[0].a[COMP_W-1-:8],
          i_pair.pix[0].c0[COMP_W-1-:8],
          i_pair.pix[0].c1[COMP_W-1-:8],
          i_pair.pix[0].c2[COMP_W-1-:8]
        };
        size[0] = 4'd8;
        count[0] = i_pair.pv[1] ? 4'd8 : 4'd4;
      end
      FMT_RGB565: begin
        chunk[0] = {32'd0, rgb1, rgb0};
        count[0] = i_pair.pv[1] ? 4'd4 : 4'd2;
      end
      FMT_UYVY: chunk[0] = {32'd0, y1, cr, y0, cb};
      FMT_YUY2: chunk[0] = {32'd0, cr, y1, cb, y0};
      FMT_P010: begin
        chunk[0] = {32'd0, wide1, wide0};
        count[0] = i_pair.pv[1] ? 4'd4 : 4'd2;
        chunk[1] = {32'd0, wide_cr, wide_cb};
        size[1]  = 4'd4;
        count[1] = 4'd4;
      end
      default: begin
        chunk[0] = {48'd0, y1, y0};
        size[0]  = 4'd2;
        count[0] = i_pair.pv[1] ? 4'd2 : 4'd1;
        chunk[1] = (i_fmt == FMT_NV21) ? {48'd0, cb, cr} : {48'd0, cr, cb};
      end
    endcase
  end

  // Take a pair unless it ends a word that its plane cannot hand on yet
  assign plane_on[0] = 1'b1;
  assign plane_on[1] = two_plane && i_pair.chroma;
  assign o_ready = (&(~wr_valid_r | grant | ~ends_word)) && (fields_left_r != '0);
  assign take = i_valid && o_ready;

  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    logic [AXI_STRB_W-1:0] mask;
    logic [AXI_DATA_W-1:0] pattern;
    logic [AXI_DATA_W-1:0] merged;
    logic [AXI_STRB_W-1:0] strb;
    logic [LANE_W:0] lane_end;
    logic word_end;
    logic row_end;
    logic block_start;
    logic [WB_ROW_WORDS_W-1:0] words_left;
    logic [WB_BEAT_INDEX_W-1:0] block_left;

    // Place the chunk in its lanes
    assign lane_end = (LANE_W + 1)'(lane_r[p]) + (LANE_W + 1)'(size[p]);
    always_comb begin
      for (int j = 0; j < AXI_STRB_W; j++) begin
        pattern[8*j+:8] = chunk[p][3'(j)&(3'(size[p])-3'd1)];
        mask[j] = (j >= 32'(lane_r[p])) && (j < 32'(lane_r[p]) + 32'(count[p]));
        merged[8*j+:8] = mask[j] ? pattern[8*j+:8] : data_r[p][8*j+:8];
      end
    end
    assign strb = strb_r[p] | mask;
    assign row_end = i_pair.eol;
    assign word_end = lane_end[LANE_W] || row_end;
    assign ends_word[p] = plane_on[p] && word_end;

    // Measure the burst at its first word
    assign block_start = (index_r[p] == '0) || (addr_r[p][WB_BEAT_INDEX_W-1:0] == '0);
    assign words_left = row_words_r[p] - index_r[p] - 1'b1;
    assign block_left = ~addr_r[p][WB_BEAT_INDEX_W-1:0];

    // Assemble words and walk the rows
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        lane_r[p]  <= '0;
        strb_r[p]  <= '0;
        index_r[p] <= '0;
      end else if (take && plane_on[p]) begin
        if (word_end) begin
          lane_r[p]  <= '0;
          strb_r[p]  <= '0;
          index_r[p] <= row_end ? '0 : index_r[p] + 1'b1;
        end else begin
          lane_r[p] <= lane_end[LANE_W-1:0];
          strb_r[p] <= strb;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (take && plane_on[p]) begin
        data_r[p] <= merged;
      end
    end

    // Start each field at its first row
    // Field 1 starts one pitch below field 0, and an interlaced frame steps
    // two pitches per row.
    always_ff @(posedge i_clk) begin
      if (i_clear) begin
        row_addr_r[p] <= (p == 0) ? i_base0[AXI_ADDR_W-1:LANE_W] : i_base1[AXI_ADDR_W-1:LANE_W];
        addr_r[p]     <= (p == 0) ? i_base0[AXI_ADDR_W-1:LANE_W] : i_base1[AXI_ADDR_W-1:LANE_W];
      end else if (take && plane_on[p] && word_end) begin
        if (row_end && i_pair.eof) begin
          row_addr_r[p] <= (p == 0) ?
              i_base0[AXI_ADDR_W-1:LANE_W] + WB_WORD_ADDR_W'(i_pitch0[PITCH_W-1:LANE_W]) :
              i_base1[AXI_ADDR_W-1:LANE_W] + WB_WORD_ADDR_W'(i_pitch1[PITCH_W-1:LANE_W]);
          addr_r[p] <= (p == 0) ?
              i_base0[AXI_ADDR_W-1:LANE_W] + WB_WORD_ADDR_W'(i_pitch0[PITCH_W-1:LANE_W]) :
              i_base1[AXI_ADDR_W-1:LANE_W] + WB_WORD_ADDR_W'(i_pitch1[PITCH_W-1:LANE_W]);
        end else if (row_end) begin
          row_addr_r[p] <= row_addr_r[p] + WB_WORD_ADDR_W'(row_step_r[p]);
          addr_r[p]     <= row_addr_r[p] + WB_WORD_ADDR_W'(row_step_r[p]);
        end else begin
          addr_r[p] <= addr_r[p] + 1'b1;
        end
      end
    end

    // Hand the word on
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        wr_valid_r[p] <= 1'b0;
      end else if (take && plane_on[p] && word_end) begin
        wr_valid_r[p] <= 1'b1;
      end else if (grant[p]) begin
        wr_valid_r[p] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (take && plane_on[p] && word_end) begin
        wr_data_r[p] <= merged;
        wr_strb_r[p] <= strb;
        wr_addr_r[p] <= addr_r[p];
        wr_first_r[p] <= block_start;
        wr_close_r[p] <= row_end || (block_left == '0);
        wr_len_r[p]   <= (WB_ROW_WORDS_W'(block_left) < words_left) ? block_left :
            WB_BEAT_INDEX_W'(words_left);
      end
    end

    // Write into the burst's slots
    assign can_write[p] = wr_valid_r[p] && i_alloc_en && (!wr_first_r[p] || i_room);

    always_ff @(posedge i_clk) begin
      if (grant[p]) begin
        slot_r[p] <= (wr_first_r[p] ? i_alloc_slot : slot_r[p]) + 1'b1;
      end
    end
  end

  // Share the write port, luma first
  assign grant[0] = can_write[0];
  assign grant[1] = can_write[1] && !can_write[0];

  always_comb begin
    logic p;
    p = !grant[0];
    o_write = |grant;
    o_write_plane = p;
    o_alloc = o_write && wr_first_r[p];
    o_alloc_plane = p;
    o_alloc_burst.addr = wr_addr_r[p];
    o_alloc_burst.len = wr_len_r[p];
    o_write_slot = wr_first_r[p] ? i_alloc_slot : slot_r[p];
    o_write_word.data = wr_data_r[p];
    o_write_word.strb = wr_strb_r[p];
    o_write_word.last = wr_close_r[p];
  end

  // Count the fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fields_left_r <= '0;
    end else if (i_clear) begin
      fields_left_r <= i_interlaced ? 2'd2 : 2'd1;
    end else if (take && i_pair.eof) begin
      fields_left_r <= fields_left_r - 1'b1;
    end
  end

  assign o_done = (fields_left_r == '0) && (wr_valid_r == '0);

  // A burst's length is known at its first word and its last word closes it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take && plane_on[0] && g_plane[0].word_end && g_plane[0].row_end |->
      index_r[0] == row_words_r[0] - 1'b1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take && plane_on[1] && g_plane[1].word_end && g_plane[1].row_end |->
      index_r[1] == row_words_r[1] - 1'b1);

endmodule
