// Scaler vertical side

module mdp_scale_vert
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
    input  logic                                                           i_range_ready,
    input  logic        [      COORD_W-1:0]                                i_src_h,
    input  logic        [      COORD_W-1:0]                                i_out_h,
    input  logic        [      COORD_W-1:0]                                i_last_row,
    input  logic        [      WORD_AW-1:0]                                i_last_word,
    input  logic        [      WORD_AW-1:0]                                i_pass_first,
    input  logic        [      WORD_AW-1:0]                                i_pass_last,
    input  logic signed [      PHASE_W-1:0]                                i_vphase,
    input  logic        [       STEP_W-1:0]                                i_vstep,
    output logic        [SCALE_PHASE_W-1:0]                                o_phase,
    input  logic signed [  SCALE_VTAPS-1:0][SCALE_COEF_W-1:0]              i_coef,
    input  logic                                                           i_valid,
    output logic                                                           o_ready,
    input  vbeat_t                                                         i_beat,
    input  logic        [              1:0]                                i_bank_full,
    output logic                                                           o_write,
    output logic                                                           o_write_bank,
    output logic                                                           o_write_last,
    output logic        [      WORD_AW-1:0]                                o_write_addr,
    output logic        [    VIDEO_PPC-1:0][       COMPS-1:0][VALUE_W-1:0] o_write_data
);

  localparam int unsigned LINE_WORDS = MAX_LINE_PIXELS / VIDEO_PPC;
  localparam int unsigned INDEX_W = POS_W - STEP_FRAC_W;
  localparam int unsigned PHASE_LSB = STEP_FRAC_W - SCALE_PHASE_W;
  localparam int unsigned SHIFT = 4;
  localparam int unsigned SLOTS = SCALE_VTAPS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LANES = VIDEO_PPC * COMPS;
  localparam int unsigned FIR_LATENCY = $clog2(SCALE_VTAPS) + 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_INFO,
    ST_DECIDE,
    ST_TAKE,
    ST_STORE,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    TAKE_KEEP,
    TAKE_FILTER,
    TAKE_DROP
  } take_e;

  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][COMP_W-1:0] line_word_t;
  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][VALUE_W-1:0] value_word_t;
  typedef logic signed [SCALE_VTAPS-1:0][SCALE_COEF_W-1:0] vcoef_t;

  typedef struct packed {
    logic               bank;
    logic               last;
    logic [WORD_AW-1:0] addr;
  } tag_t;

  state_e                                      state_r;
  take_e                                       take_r;
  state_e                                      plan_state;
  take_e                                       plan_take;
  logic        [      COORD_W-1:0]             plan_rows;
  logic        [              1:0]             pending_r;
  logic        [      COORD_W-1:0]             row_r;
  logic signed [        POS_W-1:0]             pos_r;
  logic        [      COORD_W-1:0]             rows_in_r;
  logic                                        bank_r;
  logic        [      WORD_AW-1:0]             word_r;
  logic        [      COORD_W-1:0]             tap_row        [      SLOTS];
  logic        [      COORD_W-1:0]             tap_row_r      [      SLOTS];
  logic        [SCALE_PHASE_W-1:0]             phase_r;
  logic        [        SLOTS-1:0]             tap_new_r;
  logic        [       SLOT_W-1:0]             tap_slot_r     [      SLOTS];
  vcoef_t                                      coef_r;
  logic                                        take;
  logic                                        word_last;
  logic                                        pass_word_last;
  logic                                        pass_end;
  logic                                        filter;
  logic                                        store;
  logic        [       SLOT_W-1:0]             write_slot;
  logic        [        SLOTS-1:0]             slot_read;
  logic        [        SLOTS-1:0]             slot_write;
  line_word_t                                  slot_data      [      SLOTS];

  // Stage 1: line store read data
  logic                                        s1_valid_r;
  tag_t                                        s1_tag_r;
  logic        [        SLOTS-1:0]             s1_new_r;
  logic        [       SLOT_W-1:0]             s1_slot_r      [      SLOTS];
  vcoef_t                                      s1_coef_r;
  line_word_t                                  s1_beat_r;

  // Stage 2: filter inputs, registered in the lanes
  logic                                        s2_valid_r;
  tag_t                                        s2_tag_r;
  logic        [  SCALE_VTAPS-1:0][COMP_W-1:0] sample         [      LANES];
  logic        [  FIR_LATENCY-1:0]             fir_valid_r;
  tag_t                                        fir_tag_r      [FIR_LATENCY];
  value_word_t                                 result;

  // ---------------------------------------------------------------------------
  // Row sequence

  assign o_ready = (state_r == ST_TAKE) && !i_start;
  assign take = i_valid && o_ready;
  assign word_last = (word_r == i_last_word);
  assign pass_word_last = (word_r == i_pass_last);
  assign filter = take && (take_r == TAKE_FILTER);
  assign store = (state_r == ST_STORE);
  assign pass_end = (filter && word_last) || (store && pass_word_last);

  // Plan the next input row or pass
  // At the end of a kept or dropped row the plan looks at the row count after
  // that row, so that rows follow each other without a gap.
  assign plan_rows = (state_r == ST_TAKE) ? rows_in_r + 1'b1 : rows_in_r;

  always_comb begin
    plan_state = ST_DECIDE;
    plan_take  = TAKE_KEEP;
    if (row_r == i_out_h) begin
      plan_state = (plan_rows == i_src_h) ? ST_DONE : ST_TAKE;
      plan_take  = TAKE_DROP;
    end else if (plan_rows < tap_row_r[SLOTS-1]) begin
      plan_state = ST_TAKE;
    end else if (i_bank_full[bank_r] || pending_r[bank_r]) begin
      plan_state = ST_DECIDE;
    end else if (plan_rows == tap_row_r[SLOTS-1]) begin
      plan_state = ST_TAKE;
      plan_take  = TAKE_FILTER;
    end else if (i_range_ready) begin
      plan_state = ST_STORE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r   <= (i_rst_n && i_start) ? ST_INFO : ST_IDLE;
      take_r    <= TAKE_KEEP;
      row_r     <= '0;
      rows_in_r <= '0;
      bank_r    <= 1'b0;
      word_r    <= '0;
    end else begin
      unique case (state_r)
        ST_INFO: begin
          state_r <= ST_DECIDE;
        end
        ST_DECIDE: begin
          state_r <= plan_state;
          take_r  <= plan_take;
          word_r  <= (plan_state == ST_STORE) ? i_pass_first : '0;
        end
        ST_TAKE: begin
          if (take) begin
            word_r <= word_r + 1'b1;
            if (word_last) begin
              rows_in_r <= plan_rows;
              state_r   <= plan_state;
              take_r    <= plan_take;
              word_r    <= (plan_state == ST_STORE) ? i_pass_first : '0;
            end
          end
        end
        ST_STORE: begin
          word_r <= word_r + 1'b1;
        end
        default: ;
      endcase

      // Move to the next output row
      if (pass_end) begin
        row_r   <= row_r + 1'b1;
        bank_r  <= !bank_r;
        state_r <= ST_INFO;
      end
    end
  end

  // Hold a bank from the end of its pass until its last word is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pending_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (pass_end && bank_r == 1'(b)) begin
          pending_r[b] <= 1'b1;
        end else if (o_write && o_write_last && o_write_bank == 1'(b)) begin
          pending_r[b] <= 1'b0;
        end
      end
    end
  end

  // Advance the row position
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      pos_r <= POS_W'(i_vphase);
    end else if (pass_end) begin
      pos_r <= pos_r + POS_W'(i_vstep);
    end
  end

  // Find the taps of the row
  // The newest tap is the last input row that the output row needs.
  for (genvar t = 0; t < SLOTS; t++) begin : g_tap
    mdp_scale_clamp #(
        .INDEX_W(INDEX_W)
    ) u_clamp (
        .i_index(INDEX_W'(pos_r >>> STEP_FRAC_W) + INDEX_W'(t - 1)),
        .i_last (i_last_row),
        .o_index(tap_row[t])
    );
  end

  always_ff @(posedge i_clk) begin
    tap_row_r <= tap_row;
    phase_r   <= pos_r[PHASE_LSB+:SCALE_PHASE_W];
  end

  assign o_phase = phase_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SLOTS; t++) begin
      tap_new_r[t]  <= (tap_row_r[t] == tap_row_r[SLOTS-1]);
      tap_slot_r[t] <= tap_row_r[t][SLOT_W-1:0];
    end
    coef_r <= i_coef;
  end

  // ---------------------------------------------------------------------------
  // Line store, input row r in slot r mod 4

  assign write_slot = rows_in_r[SLOT_W-1:0];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_write[s] = take && (take_r != TAKE_DROP) && (write_slot == SLOT_W'(s));
      slot_read[s]  = store || (filter && (write_slot != SLOT_W'(s)));
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    mdp_ram_1p #(
        .WORDS(LINE_WORDS),
        .WIDTH($bits(line_word_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (slot_read[s] || slot_write[s]),
        .i_we   (slot_write[s]),
        .i_addr (word_r),
        .i_wdata(i_beat.pix),
        .o_rdata(slot_data[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Filter pipeline

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      fir_valid_r <= '0;
    end else begin
      s1_valid_r  <= filter || store;
      s2_valid_r  <= s1_valid_r;
      fir_valid_r <= {fir_valid_r[FIR_LATENCY-2:0], s2_valid_r};
    end
  end

  // Capture the pass word
  always_ff @(posedge i_clk) begin
    s1_tag_r  <= '{bank: bank_r, last: pass_end, addr: word_r};
    s1_new_r  <= store ? '0 : tap_new_r;
    s1_slot_r <= tap_slot_r;
    s1_coef_r <= coef_r;
    s1_beat_r <= i_beat.pix;
  end

  // Select each tap from its slot or from the incoming row
  // The lanes register the samples and coefficients as stage 2.
  always_comb begin
    for (int p = 0; p < VIDEO_PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int t = 0; t < SCALE_VTAPS; t++) begin
          sample[p*COMPS+c][t] = s1_new_r[t] ? s1_beat_r[p][c] : slot_data[s1_slot_r[t]][p][c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r <= s1_tag_r;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mdp_scale_fir #(
        .TAPS         (SCALE_VTAPS),
        .SAMPLE_W     (COMP_W),
        .SAMPLE_SIGNED(1'b0),
        .SHIFT        (SHIFT),
        .OUT_W        (VALUE_W),
        .CLAMP        (1'b0)
    ) u_fir (
        .i_clk   (i_clk),
        .i_sample(sample[lane]),
        .i_coef  (s1_coef_r),
        .o_result(result[lane/COMPS][lane%COMPS])
    );
  end

  always_ff @(posedge i_clk) begin
    fir_tag_r[0] <= s2_tag_r;
    for (int d = 1; d < FIR_LATENCY; d++) begin
      fir_tag_r[d] <= fir_tag_r[d-1];
    end
  end

  // Write the row buffer
  assign o_write = fir_valid_r[FIR_LATENCY-1];
  assign o_write_bank = fir_tag_r[FIR_LATENCY-1].bank;
  assign o_write_last = fir_tag_r[FIR_LATENCY-1].last;
  assign o_write_addr = fir_tag_r[FIR_LATENCY-1].addr;
  assign o_write_data = result;

  // ---------------------------------------------------------------------------
  // Assertions

  vert_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready && !i_start && state_r != ST_IDLE && state_r != ST_DONE |=>
      i_start || (i_valid && $stable(
      i_beat
  )));

  vert_rows_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> rows_in_r < i_src_h);

  vert_row_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_end |-> row_r < i_out_h);


  vert_input_sol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_beat.sol == (word_r == '0));

  vert_input_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_beat.eol == word_last);

  vert_input_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !word_last |-> i_beat.pv == '1);

  vert_input_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> i_beat.eof == (word_last && rows_in_r == i_src_h - 1'b1));

  vert_filter_takes_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      filter |-> rows_in_r == tap_row_r[SLOTS-1]);

  vert_store_holds_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store |-> rows_in_r > tap_row_r[SLOTS-1] && rows_in_r <= tap_row_r[0] + COORD_W'(SLOTS));

  vert_store_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> i_range_ready);

  vert_slot_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_read & slot_write) == '0);

  vert_store_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_read | slot_write) != '0 |-> word_r <= i_last_word);

  vert_write_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> !i_bank_full[o_write_bank]);

endmodule
