// Scaler horizontal side

module mdp_scale_horiz
  import mdp_pkg::*;
#(
    localparam int unsigned POS_W   = PHASE_W + 5,
    localparam int unsigned WORD_AW = $clog2(MAX_LINE_PIXELS / VIDEO_PPC),
    localparam int unsigned COMPS   = 4,
    localparam int unsigned VALUE_W = SCALE_VALUE_W
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_start,
    input  logic        [      COORD_W-1:0]                                i_out_h,
    input  logic        [      COORD_W-1:0]                                i_last_pair,
    input  logic                                                           i_odd_w,
    input  logic        [      COORD_W-1:0]                                i_last_col,
    input  logic        [      WORD_AW-1:0]                                i_last_word,
    input  logic signed [        POS_W-1:0]                                i_hphase,
    input  logic signed [        POS_W-1:0]                                i_hphase_odd,
    input  logic        [         STEP_W:0]                                i_hstep2,
    output logic        [SCALE_PHASE_W-1:0]                                o_phase     [PPC],
    input  logic signed [  SCALE_HTAPS-1:0][SCALE_COEF_W-1:0]              i_coef      [PPC],
    input  logic                                                           i_write,
    input  logic                                                           i_write_bank,
    input  logic                                                           i_write_last,
    input  logic        [      WORD_AW-1:0]                                i_write_addr,
    input  logic        [    VIDEO_PPC-1:0][       COMPS-1:0][VALUE_W-1:0] i_write_data,
    output logic        [              1:0]                                o_bank_full,
    output logic                                                           o_valid,
    input  logic                                                           i_ready,
    output beat_t                                                          o_beat
);

  localparam int unsigned LINE_WORDS = MAX_LINE_PIXELS / VIDEO_PPC;
  localparam int unsigned HALF_WORDS = LINE_WORDS / 2;
  localparam int unsigned HALF_AW = $clog2(HALF_WORDS);
  localparam int unsigned HALVES = 2;
  localparam int unsigned INDEX_W = POS_W - STEP_FRAC_W;
  localparam int unsigned PHASE_LSB = STEP_FRAC_W - SCALE_PHASE_W;
  localparam int unsigned SHIFT = 12;
  localparam int unsigned BANKS = 2;
  localparam int unsigned WINDOW_WORDS = 3;
  localparam int unsigned WINDOW_COLS = WINDOW_WORDS * VIDEO_PPC;
  localparam int unsigned OFFSET_W = $clog2(WINDOW_COLS);
  localparam int unsigned LANES = PPC * COMPS;
  localparam int unsigned FIR_LATENCY = $clog2(SCALE_HTAPS) + 2;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FETCH_W = WORD_AW + 1;

  typedef struct packed {
    logic           bank;
    logic           first;
    logic           last;
    logic           eof;
    logic [PPC-1:0] pv;
  } tag_t;

  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][VALUE_W-1:0] value_word_t;
  typedef logic signed [SCALE_HTAPS-1:0][SCALE_COEF_W-1:0] hcoef_t;
  typedef logic [SCALE_HTAPS-1:0][COORD_W-1:0] cols_t;
  typedef logic [SCALE_HTAPS-1:0][OFFSET_W-1:0] offsets_t;
  typedef logic [WINDOW_COLS-1:0][COMPS-1:0][VALUE_W-1:0] window_t;

  logic        [      COORD_W-1:0]              row_r;
  logic        [      COORD_W-1:0]              pair_r;
  logic                                         bank_r;
  logic        [     CREDIT_W-1:0]              inflight_r;
  logic        [        BANKS-1:0]              full_r;
  logic                                         issue;
  logic                                         advance;
  logic                                         pop;

  // Stage 1: positions
  logic                                         s1_valid_r;
  tag_t                                         s1_tag_r;
  logic signed [        POS_W-1:0]              s1_pos_r       [        PPC];

  // Stage 2: clamped tap columns
  logic                                         s2_valid_r;
  tag_t                                         s2_tag_r;
  cols_t                                        s2_cols        [        PPC];
  cols_t                                        s2_cols_r      [        PPC];
  logic        [SCALE_PHASE_W-1:0]              s2_phase_r     [        PPC];

  // Stage 3: word fetch
  logic                                         s3_valid_r;
  logic                                         s3_first_r;
  tag_t                                         s3_tag_r;
  cols_t                                        s3_cols_r      [        PPC];
  logic        [SCALE_PHASE_W-1:0]              s3_phase_r     [        PPC];
  logic        [      FETCH_W-1:0]              fetch_r;
  logic        [      FETCH_W-1:0]              fetch;
  logic        [      FETCH_W-1:0]              fetch_end;
  logic        [      COORD_W-1:0]              base_col;
  logic                                         push;
  logic                                         frame_r;
  logic                                         waiting;
  logic                                         stall;
  logic                                         need;
  logic                                         ready_word;
  logic                                         ready_last;
  logic                                         skid_block;
  logic        [      FETCH_W-1:0]              level_r        [      BANKS];
  logic                                         half_read      [      BANKS] [HALVES];
  logic                                         half_write     [      BANKS] [HALVES];
  logic                                         half_skid      [      BANKS] [HALVES];
  logic        [      HALF_AW-1:0]              half_addr      [      BANKS] [HALVES];
  value_word_t                                  half_wdata     [      BANKS] [HALVES];
  value_word_t                                  half_data      [      BANKS] [HALVES];

  // Write skid: a row word whose half the fetch reads in the same cycle
  logic                                         direct;
  logic                                         skid_valid_r;
  logic                                         skid_bank_r;
  logic        [      WORD_AW-1:0]              skid_addr_r;
  value_word_t                                  skid_data_r;

  // Stage 4: fetched word
  logic                                         s4_valid_r;
  tag_t                                         s4_tag_r;
  offsets_t                                     s4_offset_r    [        PPC];
  hcoef_t                                       s4_coef_r      [        PPC];
  logic                                         s4_push_r;
  logic                                         s4_push_bank_r;
  logic                                         s4_push_half_r;
  window_t                                      window_r;

  // Stage 5: tap selection
  logic                                         s5_valid_r;
  tag_t                                         s5_tag_r;
  offsets_t                                     s5_offset_r    [        PPC];
  hcoef_t                                       s5_coef_r      [        PPC];

  // Stage 6: filter inputs, registered in the lanes
  logic                                         s6_valid_r;
  tag_t                                         s6_tag_r;
  logic        [  SCALE_HTAPS-1:0][VALUE_W-1:0] sample         [      LANES];
  logic        [  FIR_LATENCY-1:0]              fir_valid_r;
  tag_t                                         fir_tag_r      [FIR_LATENCY];
  logic        [       COMP_W-1:0]              result         [      LANES];
  beat_t                                        result_beat;

  // Output queue
  beat_t                                        queue_r        [ FIFO_DEPTH];
  logic        [      FIFO_AW-1:0]              queue_wr_r;
  logic        [      FIFO_AW-1:0]              queue_rd_r;
  logic        [     CREDIT_W-1:0]              queue_level_r;
  logic                                         queue_push;

  // ---------------------------------------------------------------------------
  // Rows and pairs
  // A pair holds a credit from issue until it leaves the output queue, so the
  // queue never overflows and the pipeline after the fetch stage never stalls.

  assign issue = frame_r && (row_r != i_out_h) && advance && (inflight_r != CREDIT_W'(FIFO_DEPTH));
  assign pop   = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      frame_r    <= i_rst_n && i_start;
      row_r      <= '0;
      pair_r     <= '0;
      bank_r     <= 1'b0;
      inflight_r <= '0;
    end else begin
      if (issue) begin
        if (pair_r == i_last_pair) begin
          pair_r <= '0;
          row_r  <= row_r + 1'b1;
          bank_r <= !bank_r;
        end else begin
          pair_r <= pair_r + 1'b1;
        end
      end
      inflight_r <= inflight_r + CREDIT_W'(issue) - CREDIT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 3, held while the fetch stage stalls

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_first_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s3_first_r <= s2_valid_r && s2_tag_r.first;
    end else if (push) begin
      s3_first_r <= 1'b0;
    end
  end

  // Step the positions of the pair
  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_tag_r <= '{
          bank: bank_r,
          first: pair_r == '0,
          last: pair_r == i_last_pair,
          eof: pair_r == i_last_pair && row_r == i_out_h - 1'b1,
          pv: (pair_r == i_last_pair && i_odd_w) ? PPC'(1) : '1
      };
      if (pair_r == '0) begin
        s1_pos_r[0] <= i_hphase;
        s1_pos_r[1] <= i_hphase_odd;
      end else begin
        for (int p = 0; p < PPC; p++) begin
          s1_pos_r[p] <= s1_pos_r[p] + POS_W'(i_hstep2);
        end
      end
    end
  end

  // Clamp the tap columns
  for (genvar p = 0; p < PPC; p++) begin : g_pixel
    for (genvar t = 0; t < SCALE_HTAPS; t++) begin : g_tap
      mdp_scale_clamp #(
          .INDEX_W(INDEX_W)
      ) u_clamp (
          .i_index(INDEX_W'(s1_pos_r[p] >>> STEP_FRAC_W) + INDEX_W'(t - 2)),
          .i_last (i_last_col),
          .o_index(s2_cols[p][t])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_tag_r  <= s1_tag_r;
      s2_cols_r <= s2_cols;
      for (int p = 0; p < PPC; p++) begin
        s2_phase_r[p] <= s1_pos_r[p][PHASE_LSB+:SCALE_PHASE_W];
      end
      s3_tag_r   <= s2_tag_r;
      s3_cols_r  <= s2_cols_r;
      s3_phase_r <= s2_phase_r;
    end
  end

  // Fetch the words up to two past the pair's first tap word
  // The first tap of the pair moves at most eight columns a pair, so one word
  // a pair is enough after the three words at the start of a row. A word can
  // be fetched once it is written, before its bank is full, so that a row
  // overlaps the input row that completes it. The last pair of a row waits for
  // the full bank, since it releases the bank.
  assign base_col = s3_cols_r[0][0];
  assign fetch = s3_first_r ? FETCH_W'(base_col >> 3) : fetch_r;
  assign fetch_end = FETCH_W'(base_col >> 3) + FETCH_W'(WINDOW_WORDS - 1);
  assign need = (fetch <= fetch_end);
  assign ready_word = full_r[s3_tag_r.bank] || (fetch < level_r[s3_tag_r.bank]);
  assign ready_last = full_r[s3_tag_r.bank] && !(skid_valid_r && (skid_bank_r == s3_tag_r.bank));
  assign skid_block = skid_valid_r && (skid_bank_r == s3_tag_r.bank) && (skid_addr_r[0] == fetch[0]);
  assign waiting = s3_valid_r && ((need && (!ready_word || skid_block)) || (s3_tag_r.last && !ready_last));
  assign push = s3_valid_r && !waiting && need;
  assign stall = waiting || (push && (fetch != fetch_end));
  assign advance = !stall;

  always_ff @(posedge i_clk) begin
    if (push) begin
      fetch_r <= fetch + 1'b1;
    end
  end

  for (genvar p = 0; p < PPC; p++) begin : g_phase
    assign o_phase[p] = s3_phase_r[p];
  end

  // ---------------------------------------------------------------------------
  // Row buffer banks
  // A bank fills from the vertical side and is read here from its first
  // written word. Each bank is two single-port halves, even and odd words. A
  // row word whose half is read in the same cycle waits one cycle in the skid,
  // which then writes ahead of any read. Writes and reads step through
  // consecutive words, so the skid drains while the next word goes to the
  // other half, and the fetch stalls only when it reads one half twice in a
  // row. A bank is released when the last pair of its row has fetched.

  assign direct = i_write && !(push && (i_write_bank == s3_tag_r.bank) && (i_write_addr[0] == fetch[0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= i_write && !direct;
    end
  end

  always_ff @(posedge i_clk) begin
    skid_bank_r <= i_write_bank;
    skid_addr_r <= i_write_addr;
    skid_data_r <= i_write_data;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        half_skid[b][h] = skid_valid_r && (skid_bank_r == 1'(b)) && (skid_addr_r[0] == 1'(h));
        half_write[b][h] = half_skid[b][h] ||
            (direct && (i_write_bank == 1'(b)) && (i_write_addr[0] == 1'(h)));
        half_read[b][h] = push && (s3_tag_r.bank == 1'(b)) && (fetch[0] == 1'(h)) &&
            (fetch <= FETCH_W'(i_last_word));
        half_wdata[b][h] = half_skid[b][h] ? skid_data_r : i_write_data;
        if (half_skid[b][h]) begin
          half_addr[b][h] = HALF_AW'(skid_addr_r >> 1);
        end else if (half_write[b][h]) begin
          half_addr[b][h] = HALF_AW'(i_write_addr >> 1);
        end else begin
          half_addr[b][h] = HALF_AW'(fetch >> 1);
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      mdp_ram_1p #(
          .WORDS(HALF_WORDS),
          .WIDTH($bits(value_word_t))
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (half_read[b][h] || half_write[b][h]),
          .i_we   (half_write[b][h]),
          .i_addr (half_addr[b][h]),
          .i_wdata(half_wdata[b][h]),
          .o_rdata(half_data[b][h])
      );
    end
  end

  // Count the words of each bank in its RAM
  // Words reach the RAM in order, the skid's word at the latest together with
  // the next one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int b = 0; b < BANKS; b++) begin
        level_r[b] <= '0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (s3_valid_r && s3_tag_r.last && !stall && s3_tag_r.bank == 1'(b)) begin
          level_r[b] <= '0;
        end else if (direct && i_write_bank == 1'(b)) begin
          level_r[b] <= FETCH_W'(i_write_addr) + 1'b1;
        end else if (skid_valid_r && skid_bank_r == 1'(b)) begin
          level_r[b] <= FETCH_W'(skid_addr_r) + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      full_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_write && i_write_last && i_write_bank == 1'(b)) begin
          full_r[b] <= 1'b1;
        end else if (s3_valid_r && s3_tag_r.last && !stall && s3_tag_r.bank == 1'(b)) begin
          full_r[b] <= 1'b0;
        end
      end
    end
  end

  assign o_bank_full = full_r;

  // ---------------------------------------------------------------------------
  // Stages 4 to 6

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s4_valid_r  <= 1'b0;
      s4_push_r   <= 1'b0;
      s5_valid_r  <= 1'b0;
      s6_valid_r  <= 1'b0;
      fir_valid_r <= '0;
    end else begin
      s4_valid_r  <= s3_valid_r && !stall;
      s4_push_r   <= push;
      s5_valid_r  <= s4_valid_r;
      s6_valid_r  <= s5_valid_r;
      fir_valid_r <= {fir_valid_r[FIR_LATENCY-2:0], s6_valid_r};
    end
  end

  // Tap offsets within the window and coefficients
  // A tap lies at most 16 columns past the start of the first tap's word, so
  // the low five bits of the difference are exact.
  always_ff @(posedge i_clk) begin
    s4_tag_r       <= s3_tag_r;
    s4_push_bank_r <= s3_tag_r.bank;
    s4_push_half_r <= fetch[0];
    for (int p = 0; p < PPC; p++) begin
      for (int t = 0; t < SCALE_HTAPS; t++) begin
        s4_offset_r[p][t] <= OFFSET_W'(s3_cols_r[p][t] - {base_col[COORD_W-1:3], 3'b000});
      end
      s4_coef_r[p] <= i_coef[p];
    end
  end

  // Shift the fetched word into the window
  always_ff @(posedge i_clk) begin
    if (s4_push_r) begin
      window_r <= {half_data[s4_push_bank_r][s4_push_half_r], window_r[WINDOW_COLS-1:VIDEO_PPC]};
    end
  end

  always_ff @(posedge i_clk) begin
    s5_tag_r    <= s4_tag_r;
    s5_offset_r <= s4_offset_r;
    s5_coef_r   <= s4_coef_r;
  end

  // Select the taps
  // The lanes register the samples and coefficients as stage 6.
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int t = 0; t < SCALE_HTAPS; t++) begin
          sample[p*COMPS+c][t] = window_r[s5_offset_r[p][t]][c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s6_tag_r <= s5_tag_r;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mdp_scale_fir #(
        .TAPS         (SCALE_HTAPS),
        .SAMPLE_W     (VALUE_W),
        .SAMPLE_SIGNED(1'b1),
        .SHIFT        (SHIFT),
        .OUT_W        (COMP_W),
        .CLAMP        (1'b1)
    ) u_fir (
        .i_clk   (i_clk),
        .i_sample(sample[lane]),
        .i_coef  (s5_coef_r[lane/COMPS]),
        .o_result(result[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    fir_tag_r[0] <= s6_tag_r;
    for (int d = 1; d < FIR_LATENCY; d++) begin
      fir_tag_r[d] <= fir_tag_r[d-1];
    end
  end

  // Build the beat, with a missing last pixel at zero
  always_comb begin
    result_beat         = '0;
    result_beat.pv      = fir_tag_r[FIR_LATENCY-1].pv;
    result_beat.sol     = fir_tag_r[FIR_LATENCY-1].first;
    result_beat.eol     = fir_tag_r[FIR_LATENCY-1].last;
    result_beat.eof     = fir_tag_r[FIR_LATENCY-1].eof;
    result_beat.premult = 1'b0;
    for (int p = 0; p < PPC; p++) begin
      if (result_beat.pv[p]) begin
        result_beat.pix[p] = {
          result[p*COMPS+3], result[p*COMPS+2], result[p*COMPS+1], result[p*COMPS+0]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue

  assign queue_push = fir_valid_r[FIR_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_wr_r] <= result_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_level_r <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_level_r <= queue_level_r + CREDIT_W'(queue_push) - CREDIT_W'(pop);
    end
  end

  assign o_valid = (queue_level_r != '0) && !i_start;
  assign o_beat  = queue_r[queue_rd_r];

  // ---------------------------------------------------------------------------
  // Assertions

  horiz_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= CREDIT_W'(FIFO_DEPTH));

  horiz_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && !pop |-> queue_level_r < CREDIT_W'(FIFO_DEPTH));

  horiz_queue_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_level_r <= inflight_r);

  horiz_read_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> full_r[s3_tag_r.bank] || fetch < level_r[s3_tag_r.bank]);

  horiz_release_full_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_tag_r.last && !stall |-> full_r[s3_tag_r.bank] &&
      !(skid_valid_r && skid_bank_r == s3_tag_r.bank));

  horiz_half_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(half_read[0][0] && half_write[0][0]) && !(half_read[0][1] && half_write[0][1]) &&
      !(half_read[1][0] && half_write[1][0]) && !(half_read[1][1] && half_write[1][1]));

  horiz_skid_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_valid_r |-> half_write[skid_bank_r][skid_addr_r[0]]);

  horiz_writes_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_valid_r && i_write && i_write_bank == skid_bank_r |-> i_write_addr[0] != skid_addr_r[0]);

  horiz_window_covers_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_first_r |-> fetch <= fetch_end + 1'b1);

  horiz_offset_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> s3_cols_r[1][SCALE_HTAPS-1] - {base_col[COORD_W-1:3], 3'b000} < COORD_W'(WINDOW_COLS));

  horiz_row_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> row_r < i_out_h);

endmodule
