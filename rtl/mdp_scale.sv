// Polyphase scaler

module mdp_scale
  import mdp_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_copy,
    input  logic        [COORD_W-1:0] i_src_w,
    input  logic        [COORD_W-1:0] i_src_h,
    input  logic        [COORD_W-1:0] i_out_w,
    input  logic        [COORD_W-1:0] i_out_h,
    input  logic signed [PHASE_W-1:0] i_hphase,
    input  logic signed [PHASE_W-1:0] i_vphase,
    input  logic        [ STEP_W-1:0] i_hstep,
    input  logic        [ STEP_W-1:0] i_vstep,
    input  scoef_wr_t                 i_coef_wr,
    input  logic                      i_valid,
    output logic                      o_ready,
    input  vbeat_t                    i_beat,
    output logic                      o_valid,
    input  logic                      i_ready,
    output beat_t                     o_beat
);

  localparam int unsigned POS_W = PHASE_W + 5;
  localparam int unsigned INDEX_W = POS_W - STEP_FRAC_W;
  localparam int unsigned WORD_AW = $clog2(MAX_LINE_PIXELS / VIDEO_PPC);
  localparam int unsigned COMPS = 4;
  localparam int unsigned VALUE_W = SCALE_VALUE_W;
  localparam int unsigned COPY_W = (COPIES > 1) ? $clog2(COPIES) : 1;
  localparam int unsigned SETUP_CYCLES = COORD_W + 2;
  localparam int unsigned SETUP_W = $clog2(SETUP_CYCLES + 1);

  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][VALUE_W-1:0] value_word_t;
  typedef logic signed [SCALE_VTAPS-1:0][SCALE_COEF_W-1:0] vcoef_t;
  typedef logic signed [SCALE_HTAPS-1:0][SCALE_COEF_W-1:0] hcoef_t;

  typedef struct packed {
    vcoef_t v;
    hcoef_t h;
  } phase_coef_t;

  // Frame settings
  logic        [      COORD_W-1:0]                   src_h_r;
  logic                                              odd_w_r;
  logic        [      COORD_W-1:0]                   out_h_r;
  logic signed [        POS_W-1:0]                   hphase_r;
  logic        [       STEP_W-1:0]                   vstep_r;
  logic        [       COPY_W-1:0]                   copy_r;

  // Values derived during setup
  logic        [      COORD_W-1:0]                   last_col_r;
  logic        [      COORD_W-1:0]                   last_row_r;
  logic        [      WORD_AW-1:0]                   last_word_r;
  logic        [      COORD_W-1:0]                   last_pair_r;
  logic signed [        POS_W-1:0]                   hphase_odd_r;
  logic        [         STEP_W:0]                   hstep2_r;
  logic        [      COORD_W-1:0]                   pass_first_col;
  logic        [      COORD_W-1:0]                   pass_last_col;
  logic        [      WORD_AW-1:0]                   pass_first_r;
  logic        [      WORD_AW-1:0]                   pass_last_r;
  logic        [      SETUP_W-1:0]                   setup_r;
  logic        [      COORD_W-1:0]                   setup_count_r;
  logic signed [        POS_W-1:0]                   setup_step_r;
  logic signed [        POS_W-1:0]                   setup_pos_r;
  logic                                              range_ready;

  // Coefficients
  phase_coef_t [       COPIES-1:0][SCALE_PHASES-1:0] coef_r;
  logic        [       COPY_W-1:0]                   write_copy;
  logic        [SCALE_PHASE_W-1:0]                   vert_phase;
  logic        [SCALE_PHASE_W-1:0]                   horiz_phase    [PPC];
  hcoef_t                                            horiz_coef     [PPC];

  // Row buffer writes
  logic                                              write;
  logic                                              write_bank;
  logic                                              write_last;
  logic        [      WORD_AW-1:0]                   write_addr;
  value_word_t                                       write_data;
  logic        [              1:0]                   bank_full;

  // ---------------------------------------------------------------------------
  // Frame settings, sampled at the start

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      src_h_r      <= i_src_h;
      odd_w_r      <= i_out_w[0];
      out_h_r      <= i_out_h;
      hphase_r     <= POS_W'(i_hphase);
      vstep_r      <= i_vstep;
      copy_r       <= (COPIES > 1) ? COPY_W'(i_copy) : '0;
      last_col_r   <= i_src_w - 1'b1;
      last_row_r   <= i_src_h - 1'b1;
      last_word_r  <= WORD_AW'((i_src_w - 1'b1) >> 3);
      last_pair_r  <= (i_out_w - 1'b1) >> 1;
      hphase_odd_r <= POS_W'(i_hphase) + POS_W'(i_hstep);
      hstep2_r     <= {i_hstep, 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // Setup
  // A row pass without a new input row filters only the words that some output
  // column uses, so its length follows the output width. The position of the
  // last output column is multiplied out by shift and add.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else if (i_start) begin
      setup_r <= SETUP_W'(SETUP_CYCLES);
    end else if (setup_r != '0) begin
      setup_r <= setup_r - 1'b1;
    end
  end

  assign range_ready = (setup_r == '0);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      setup_count_r <= i_out_w - 1'b1;
      setup_step_r  <= POS_W'(i_hstep);
      setup_pos_r   <= POS_W'(i_hphase);
    end else begin
      setup_count_r <= setup_count_r >> 1;
      setup_step_r  <= setup_step_r <<< 1;
      if (setup_count_r[0]) begin
        setup_pos_r <= setup_pos_r + setup_step_r;
      end
    end
  end

  mdp_scale_clamp #(
      .INDEX_W(INDEX_W)
  ) u_first_col (
      .i_index(INDEX_W'(hphase_r >>> STEP_FRAC_W) - INDEX_W'(2)),
      .i_last (last_col_r),
      .o_index(pass_first_col)
  );

  mdp_scale_clamp #(
      .INDEX_W(INDEX_W)
  ) u_last_col (
      .i_index(INDEX_W'(setup_pos_r >>> STEP_FRAC_W) + INDEX_W'(SCALE_HTAPS - 3)),
      .i_last (last_col_r),
      .o_index(pass_last_col)
  );

  always_ff @(posedge i_clk) begin
    pass_first_r <= WORD_AW'(pass_first_col >> 3);
    pass_last_r  <= WORD_AW'(pass_last_col >> 3);
  end

  // ---------------------------------------------------------------------------
  // Coefficient copies
  // The table is a packed array so that it maps to flops: three phases are read
  // in every cycle.

  assign write_copy = (COPIES > 1) ? COPY_W'(i_coef_wr.bank) : '0;

  always_ff @(posedge i_clk) begin
    if (i_coef_wr.we) begin
      coef_r[write_copy][i_coef_wr.addr] <= '{v: i_coef_wr.vcoef, h: i_coef_wr.hcoef};
    end
  end

  for (genvar p = 0; p < PPC; p++) begin : g_horiz_coef
    assign horiz_coef[p] = coef_r[copy_r][horiz_phase[p]].h;
  end

  // ---------------------------------------------------------------------------
  // Vertical and horizontal sides

  mdp_scale_vert u_vert (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_range_ready(range_ready),
      .i_src_h      (src_h_r),
      .i_out_h      (out_h_r),
      .i_last_row   (last_row_r),
      .i_last_word  (last_word_r),
      .i_pass_first (pass_first_r),
      .i_pass_last  (pass_last_r),
      .i_vphase     (i_vphase),
      .i_vstep      (vstep_r),
      .o_phase      (vert_phase),
      .i_coef       (coef_r[copy_r][vert_phase].v),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_beat       (i_beat),
      .i_bank_full  (bank_full),
      .o_write      (write),
      .o_write_bank (write_bank),
      .o_write_last (write_last),
      .o_write_addr (write_addr),
      .o_write_data (write_data)
  );

  mdp_scale_horiz u_horiz (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_out_h     (out_h_r),
      .i_last_pair (last_pair_r),
      .i_odd_w     (odd_w_r),
      .i_last_col  (last_col_r),
      .i_last_word (last_word_r),
      .i_hphase    (hphase_r),
      .i_hphase_odd(hphase_odd_r),
      .i_hstep2    (hstep2_r),
      .o_phase     (horiz_phase),
      .i_coef      (horiz_coef),
      .i_write     (write),
      .i_write_bank(write_bank),
      .i_write_last(write_last),
      .i_write_addr(write_addr),
      .i_write_data(write_data),
      .o_bank_full (bank_full),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_beat      (o_beat)
  );

  // ---------------------------------------------------------------------------
  // Assertions

  logic [COORD_W-1:0] out_rows_r;
  logic [COORD_W-1:0] out_pairs_r;
  logic               frame_r;

  // Count emitted rows and pairs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      out_rows_r  <= '0;
      out_pairs_r <= '0;
      frame_r     <= i_rst_n && i_start;
    end else if (o_valid && i_ready) begin
      out_pairs_r <= o_beat.eol ? '0 : out_pairs_r + 1'b1;
      if (o_beat.eol) begin
        out_rows_r <= out_rows_r + 1'b1;
      end
    end
  end

  scale_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> i_start || (o_valid && $stable(
      o_beat
  )));

  scale_output_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> frame_r && out_rows_r < out_h_r);

  scale_output_row_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_beat.sol == (out_pairs_r == '0) && o_beat.eol == (out_pairs_r == last_pair_r));

  scale_output_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_beat.eof == (o_beat.eol && out_rows_r == out_h_r - 1'b1));

  scale_output_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_beat.pv == ((o_beat.eol && odd_w_r) ? 2'b01 : 2'b11) && !o_beat.premult);

endmodule
