// Plane byte aligner

module mdp_unpack_align
  import mdp_pkg::*;
#(
    parameter  int unsigned WINDOW_BYTES = 32,
    localparam int unsigned WINDOW_W     = 8 * WINDOW_BYTES,
    localparam int unsigned OFFSET_W     = $clog2(AXI_BEAT_BYTES),
    localparam int unsigned SIZE_W       = OFFSET_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_go,
    input  logic [  OFFSET_W-1:0] i_head,
    input  logic [   COORD_W-1:0] i_last_word,
    input  logic [   COORD_W-1:0] i_last_group,
    input  logic [   COORD_W-1:0] i_last_row,
    input  logic [    SIZE_W-1:0] i_step,
    input  logic [    SIZE_W-1:0] i_window,
    input  logic                  i_word_valid,
    output logic                  o_word_ready,
    input  logic [AXI_DATA_W-1:0] i_word,
    output logic                  o_avail,
    input  logic                  i_take,
    output logic [  WINDOW_W-1:0] o_bytes,
    output logic                  o_first_group,
    output logic                  o_last_group,
    output logic                  o_last_row
);

  localparam logic [SIZE_W-1:0] BEAT_BYTES = SIZE_W'(AXI_BEAT_BYTES);

  logic                  running_r;
  logic [AXI_DATA_W-1:0] word_r;
  logic                  word_valid_r;
  logic [  OFFSET_W-1:0] offset_r;
  logic [   COORD_W-1:0] words_left_r;
  logic [   COORD_W-1:0] groups_left_r;
  logic [   COORD_W-1:0] rows_left_r;
  logic                  first_r;

  logic [    SIZE_W-1:0] window_end;
  logic [    SIZE_W-1:0] step_end;
  logic                  need_next;
  logic                  step_over;
  logic                  last_group;
  logic                  last_row;
  logic                  leave;
  logic                  refill;
  logic                  discard;
  logic                  load;

  // Window position within the held word
  // The next word is needed only when the window reaches past the held word
  // and the row still has a word after it. Bytes past the row end are never
  // waited for, because the next word may belong to the next row or frame.
  assign window_end = {1'b0, offset_r} + i_window;
  assign step_end = {1'b0, offset_r} + i_step;
  assign need_next = (window_end > BEAT_BYTES) && (words_left_r != '0);
  assign step_over = step_end[OFFSET_W];
  assign last_group = groups_left_r == '0;
  assign last_row = rows_left_r == '0;

  assign o_avail = running_r && word_valid_r && (!need_next || i_word_valid);
  assign o_bytes = WINDOW_W'({i_word, word_r} >> {offset_r, 3'b000});
  assign o_first_group = first_r;
  assign o_last_group = last_group;
  assign o_last_row = last_row;

  // Decide the fate of the held word and the offered word
  always_comb begin
    leave   = 1'b0;
    refill  = 1'b0;
    discard = 1'b0;
    if (i_rst_n && running_r && !i_flush) begin
      if (i_take) begin
        if (last_group && need_next) begin
          leave   = 1'b1;
          discard = 1'b1;
        end else if (last_group) begin
          leave  = 1'b1;
          refill = !last_row;
        end else if (step_over) begin
          leave  = 1'b1;
          refill = 1'b1;
        end
      end else if (!word_valid_r) begin
        refill = 1'b1;
      end
    end
  end

  assign o_word_ready = refill || discard;
  assign load = refill && i_word_valid;

  // Hold one word
  always_ff @(posedge i_clk) begin
    if (load) begin
      word_r <= i_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      word_valid_r <= 1'b0;
    end else if (load) begin
      word_valid_r <= 1'b1;
    end else if (leave) begin
      word_valid_r <= 1'b0;
    end
  end

  // Walk groups, words and rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r     <= 1'b0;
      first_r       <= 1'b0;
      offset_r      <= '0;
      words_left_r  <= '0;
      groups_left_r <= '0;
      rows_left_r   <= '0;
    end else if (i_go) begin
      running_r     <= 1'b1;
      first_r       <= 1'b1;
      offset_r      <= i_head;
      words_left_r  <= i_last_word;
      groups_left_r <= i_last_group;
      rows_left_r   <= i_last_row;
    end else if (i_take) begin
      first_r <= last_group;
      if (last_group) begin
        offset_r      <= i_head;
        words_left_r  <= i_last_word;
        groups_left_r <= i_last_group;
        rows_left_r   <= rows_left_r - 1'b1;
        if (last_row) begin
          running_r <= 1'b0;
        end
      end else begin
        offset_r      <= step_end[OFFSET_W-1:0];
        groups_left_r <= groups_left_r - 1'b1;
        if (step_over) begin
          words_left_r <= words_left_r - 1'b1;
        end
      end
    end
  end

  align_take_when_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_take |-> o_avail);

  align_discard_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) discard |-> i_word_valid);

  align_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_go |-> !running_r);

  align_idle_holds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r |-> !word_valid_r);

  align_window_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r |-> i_window >= i_step && i_window <= SIZE_W'(WINDOW_BYTES) && i_step != '0);

endmodule
