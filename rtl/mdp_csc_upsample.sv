// Chroma upsampler

module mdp_csc_upsample
  import mdp_pkg::*;
#(
    localparam int unsigned SLOTS    = VIDEO_PPC / 2 + 1,
    localparam int unsigned OFFSET_W = $clog2(AXI_BEAT_BYTES)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,
    input  logic                                          i_go,
    input  logic                                          i_planar,
    input  logic                                          i_wide,
    input  logic                                          i_swap,
    input  logic                                          i_linear,
    input  logic                                          i_odd_x,
    input  logic                                          i_odd_y,
    input  logic [   COORD_W-1:0]                         i_row_max,
    input  logic [  OFFSET_W-1:0]                         i_head,
    input  logic [   COORD_W-1:0]                         i_last_word,
    input  logic [   COORD_W-1:0]                         i_last_group,
    input  logic [   COORD_W-1:0]                         i_last_row,
    input  logic [           2:0]                         i_edge_slot,
    input  logic                                          i_word_valid,
    output logic                                          o_word_ready,
    input  logic [AXI_DATA_W-1:0]                         i_word,
    output logic                                          o_rows_ready,
    input  logic                                          i_issue,
    input  logic                                          i_issue_eol,
    input  logic                                          i_issue_eof,
    input  logic [     SLOTS-1:0][       1:0][COMP_W-1:0] i_pair_chroma,
    output logic [ VIDEO_PPC-1:0][COMP_W-1:0]             o_cb,
    output logic [ VIDEO_PPC-1:0][COMP_W-1:0]             o_cr
);

  localparam int unsigned WORD_SAMPLES = VIDEO_PPC / 2;
  localparam int unsigned GROUP_SAMPLES = 2 * WORD_SAMPLES;
  localparam int unsigned LINES = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned LINE_WORDS = 256;
  localparam int unsigned LINE_AW = $clog2(LINE_WORDS);
  localparam int unsigned LINE_BEAT_W = LINE_AW + 1;
  localparam int unsigned SIZE_W = OFFSET_W + 1;
  localparam int unsigned ROWS_W = 4;

  typedef struct packed {
    logic [COMP_W-1:0] cr;
    logic [COMP_W-1:0] cb;
  } chroma_t;

  localparam int unsigned LINE_WORD_W = WORD_SAMPLES * $bits(chroma_t);

  function automatic logic [COMP_W-1:0] average(input logic [COMP_W-1:0] x,
                                                input logic [COMP_W-1:0] y);
    return COMP_W'(({1'b0, x} + {1'b0, y} + 1'b1) >> 1);
  endfunction

  function automatic chroma_t average_pair(input chroma_t x, input chroma_t y);
    return '{cr: average(x.cr, y.cr), cb: average(x.cb, y.cb)};
  endfunction

  // ---------------------------------------------------------------------------
  // Chroma plane words

  logic                  align_avail;
  logic                  align_take;
  logic [AXI_DATA_W-1:0] align_bytes;
  logic                  align_last_group;
  logic                  align_last_row;
  logic                  align_first_unused;
  logic [    SIZE_W-1:0] group_bytes;

  assign group_bytes = i_wide ? SIZE_W'(4 * GROUP_SAMPLES) : SIZE_W'(2 * GROUP_SAMPLES);

  mdp_unpack_align #(
      .WINDOW_BYTES(AXI_BEAT_BYTES)
  ) u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_start),
      .i_go         (i_go && i_planar),
      .i_head       (i_head),
      .i_last_word  (i_last_word),
      .i_last_group (i_last_group),
      .i_last_row   (i_last_row),
      .i_step       (group_bytes),
      .i_window     (group_bytes),
      .i_word_valid (i_word_valid),
      .o_word_ready (o_word_ready),
      .i_word       (i_word),
      .o_avail      (align_avail),
      .i_take       (align_take),
      .o_bytes      (align_bytes),
      .o_first_group(align_first_unused),
      .o_last_group (align_last_group),
      .o_last_row   (align_last_row)
  );

  // ---------------------------------------------------------------------------
  // Row bookkeeping
  // Chroma row r of the frame goes to line r mod 2. The loader may fill a line
  // once the luma side no longer needs the row held there: ahead_r counts
  // rows started by the loader past the luma side's first needed row, and
  // ready_r counts rows fully written past it.

  logic                          reader_done_r;
  logic                          all_loaded_r;
  logic signed [     ROWS_W-1:0] ahead_r;
  logic signed [     ROWS_W-1:0] ready_r;
  logic                          load_line_r;
  logic        [    LINE_AW-1:0] load_addr_r;
  logic                          write_valid_r;
  logic                          write_line_r;
  logic        [    LINE_AW-1:0] write_addr_r;
  logic                          write_row_end_r;
  logic                          write_frame_end_r;
  logic        [ AXI_DATA_W-1:0] write_bytes_r;
  logic                          odd_row_r;
  logic                          first_line_r;
  logic signed [      COORD_W:0] rows_to_max_r;
  logic                          blend_r;
  logic        [LINE_BEAT_W-1:0] beat_r;
  logic                          row_step;
  logic                          row_done;
  logic                          row_written;
  logic                          next_odd_row;
  logic signed [      COORD_W:0] next_rows_to_max;

  assign align_take = align_avail && (reader_done_r || ahead_r <= ROWS_W'(1));
  assign o_rows_ready = !i_planar || all_loaded_r || (ready_r > $signed(ROWS_W'(blend_r)));

  // Advance the luma row: the first chroma row moves on after odd rows
  assign row_done = i_issue && i_issue_eol;
  assign row_step = row_done && odd_row_r;
  assign row_written = write_valid_r && write_row_end_r;
  assign next_odd_row = !odd_row_r;
  assign next_rows_to_max = rows_to_max_r - (COORD_W + 1)'(row_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      reader_done_r <= 1'b0;
      odd_row_r     <= 1'b0;
      first_line_r  <= 1'b0;
      rows_to_max_r <= '0;
      blend_r       <= 1'b0;
      beat_r        <= '0;
    end else if (i_go) begin
      odd_row_r     <= i_odd_y;
      first_line_r  <= 1'b0;
      rows_to_max_r <= (COORD_W + 1)'(i_row_max);
      blend_r       <= i_planar && i_linear && i_odd_y && (i_row_max != '0);
      beat_r        <= '0;
    end else if (i_issue) begin
      beat_r <= i_issue_eol ? '0 : beat_r + 1'b1;
      if (i_issue_eof) begin
        reader_done_r <= 1'b1;
      end
      if (i_issue_eol) begin
        odd_row_r     <= next_odd_row;
        first_line_r  <= first_line_r ^ row_step;
        rows_to_max_r <= next_rows_to_max;
        blend_r       <= i_planar && i_linear && next_odd_row && (next_rows_to_max > 0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ahead_r <= '0;
      ready_r <= '0;
      all_loaded_r <= 1'b0;
    end else begin
      ahead_r <= ahead_r + ROWS_W'(align_take && align_last_group) - ROWS_W'(row_step);
      ready_r <= ready_r + ROWS_W'(row_written) - ROWS_W'(row_step);
      if (row_written && write_frame_end_r) begin
        all_loaded_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line writes, one cycle after the take

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      load_line_r   <= 1'b0;
      load_addr_r   <= '0;
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= align_take;
      if (align_take) begin
        load_addr_r <= align_last_group ? '0 : load_addr_r + 1'b1;
        if (align_last_group) begin
          load_line_r <= !load_line_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    write_line_r      <= load_line_r;
    write_addr_r      <= load_addr_r;
    write_row_end_r   <= align_last_group;
    write_frame_end_r <= align_last_group && align_last_row;
    write_bytes_r     <= align_bytes;
  end

  // Expand a group of eight samples
  chroma_t [GROUP_SAMPLES-1:0] write_samples;

  always_comb begin
    for (int i = 0; i < GROUP_SAMPLES; i++) begin
      if (i_wide) begin
        write_samples[i].cb = expand10(write_bytes_r[32*i+6+:10]);
        write_samples[i].cr = expand10(write_bytes_r[32*i+22+:10]);
      end else if (i_swap) begin
        write_samples[i].cr = expand8(write_bytes_r[16*i+:8]);
        write_samples[i].cb = expand8(write_bytes_r[16*i+8+:8]);
      end else begin
        write_samples[i].cb = expand8(write_bytes_r[16*i+:8]);
        write_samples[i].cr = expand8(write_bytes_r[16*i+8+:8]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two chroma lines, each in two banks of four samples a word
  // Beat k needs word k and the first sample of word k + 1. Word k sits in
  // bank k mod 2, so the two words of a beat never share a bank.

  logic [LINES-1:0][  BANKS-1:0]                  line_read;
  logic [LINES-1:0][  BANKS-1:0]                  line_write;
  logic [LINES-1:0][  BANKS-1:0][LINE_WORD_W-1:0] line_data;
  logic [BANKS-1:0][LINE_AW-1:0]                  read_addr;

  assign read_addr[0] = LINE_AW'((beat_r + 1'b1) >> 1);
  assign read_addr[1] = LINE_AW'(beat_r >> 1);

  for (genvar l = 0; l < LINES; l++) begin : g_line
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign line_read[l][b]  = i_issue && i_planar && ((first_line_r == l[0]) || blend_r);
      assign line_write[l][b] = write_valid_r && (write_line_r == l[0]);

      mdp_ram_1p #(
          .WORDS(LINE_WORDS),
          .WIDTH(LINE_WORD_W)
      ) u_line (
          .i_clk  (i_clk),
          .i_en   (line_read[l][b] || line_write[l][b]),
          .i_we   (line_write[l][b]),
          .i_addr (line_write[l][b] ? write_addr_r : read_addr[b]),
          .i_wdata(write_samples[WORD_SAMPLES*b+:WORD_SAMPLES]),
          .o_rdata(line_data[l][b])
      );

      upsample_line_port_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(line_read[l][b] && line_write[l][b]));
    end
  end

  // ---------------------------------------------------------------------------
  // S1: gather five chroma slots of the two rows

  logic                s1_line_r;
  logic                s1_blend_r;
  logic                s1_odd_beat_r;
  logic                s1_eol_r;
  chroma_t [SLOTS-1:0] s1_upper;
  chroma_t [SLOTS-1:0] s1_lower;

  always_ff @(posedge i_clk) begin
    s1_line_r     <= first_line_r;
    s1_blend_r    <= blend_r;
    s1_odd_beat_r <= beat_r[0];
    s1_eol_r      <= i_issue_eol;
  end

  always_comb begin
    logic    [LINE_WORD_W-1:0] upper_own;
    logic    [LINE_WORD_W-1:0] lower_own;
    chroma_t                   upper_next;
    chroma_t                   lower_next;
    upper_own  = line_data[s1_line_r][s1_odd_beat_r];
    lower_own  = line_data[!s1_line_r][s1_odd_beat_r];
    upper_next = line_data[s1_line_r][!s1_odd_beat_r][$bits(chroma_t)-1:0];
    lower_next = line_data[!s1_line_r][!s1_odd_beat_r][$bits(chroma_t)-1:0];
    for (int j = 0; j < SLOTS; j++) begin
      if (!i_planar) begin
        s1_upper[j] = '{cr: i_pair_chroma[j][1], cb: i_pair_chroma[j][0]};
        s1_lower[j] = s1_upper[j];
      end else if (j < WORD_SAMPLES) begin
        s1_upper[j] = upper_own[$bits(chroma_t)*j+:$bits(chroma_t)];
        s1_lower[j] = lower_own[$bits(chroma_t)*j+:$bits(chroma_t)];
      end else begin
        s1_upper[j] = upper_next;
        s1_lower[j] = lower_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2: vertical step and edge sample

  chroma_t [SLOTS-1:0] s2_upper_r;
  chroma_t [SLOTS-1:0] s2_lower_r;
  logic                s2_blend_r;
  logic                s2_eol_r;
  chroma_t [SLOTS-1:0] s2_vertical;
  chroma_t [SLOTS-1:0] s2_edged;

  always_ff @(posedge i_clk) begin
    s2_upper_r <= s1_upper;
    s2_lower_r <= s1_lower;
    s2_blend_r <= s1_blend_r;
    s2_eol_r   <= s1_eol_r;
  end

  // Replace the sample after the last fetched one by the last one, which is
  // the clamp to the crop's last chroma sample
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      s2_vertical[j] = s2_blend_r ? average_pair(s2_upper_r[j], s2_lower_r[j]) : s2_upper_r[j];
    end
    s2_edged[0] = s2_vertical[0];
    for (int j = 1; j < SLOTS; j++) begin
      s2_edged[j] = (s2_eol_r && i_edge_slot == 3'(j)) ? s2_vertical[j-1] : s2_vertical[j];
    end
  end

  // ---------------------------------------------------------------------------
  // S3: horizontal step

  chroma_t [SLOTS-1:0] s3_slots_r;

  always_ff @(posedge i_clk) begin
    s3_slots_r <= s2_edged;
  end

  always_comb begin
    for (int i = 0; i < VIDEO_PPC; i++) begin
      int unsigned position;
      chroma_t     value;
      position = i + 32'(i_odd_x);
      if (position % 2 == 1 && i_linear) begin
        value = average_pair(s3_slots_r[position/2], s3_slots_r[position/2+1]);
      end else begin
        value = s3_slots_r[position/2];
      end
      o_cb[i] = value.cb;
      o_cr[i] = value.cr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions

  upsample_rows_ahead_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_planar && !reader_done_r && !all_loaded_r |-> ahead_r >= 0 && ahead_r <= 2);

  upsample_rows_ready_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_planar && !reader_done_r && !all_loaded_r |-> ready_r >= 0 && ready_r <= ahead_r);

  upsample_issue_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) i_issue |-> o_rows_ready);

  upsample_read_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_issue && i_planar |-> beat_r < LINE_BEAT_W'(2 * LINE_WORDS - 1));

endmodule
