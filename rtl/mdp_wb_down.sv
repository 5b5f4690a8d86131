// Write-back chroma downsampling

module mdp_wb_down
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  wb_chroma_e               i_chroma,
    input  logic       [COORD_W-1:0] i_h,
    input  logic                     i_valid,
    output logic                     o_ready,
    // Premultiplication is not kept in memory
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                    i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_valid,
    input  logic                     i_ready,
    output wb_pair_t                 o_pair
);

  localparam int unsigned PAIRS = WB_MAX_WIDTH / PPC;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned QUAD_W = WB_SUM_W + 1;

  logic                      advance;
  logic                      take;
  logic     [    PAIR_W-1:0] pair_r;
  logic     [   COORD_W-1:0] row_r;
  logic                      odd_row;
  logic                      last_row;
  logic     [    COMP_W-1:0] right_cb;
  logic     [    COMP_W-1:0] right_cr;
  logic     [  WB_SUM_W-1:0] sum_cb;
  logic     [  WB_SUM_W-1:0] sum_cr;
  logic                      ram_en;
  logic     [2*WB_SUM_W-1:0] ram_rdata;

  logic                      mid_valid_r;
  // Premultiplication is not kept in memory
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                     mid_beat_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  WB_SUM_W-1:0] mid_cb_r;
  logic     [  WB_SUM_W-1:0] mid_cr_r;
  logic                      mid_quad_r;
  logic                      mid_chroma_r;

  logic     [    QUAD_W-1:0] quad_cb;
  logic     [    QUAD_W-1:0] quad_cr;
  logic                      out_valid_r;
  wb_pair_t                  out_pair_r;

  assign advance = !out_valid_r || i_ready;
  assign o_ready = advance;
  assign take = i_valid && advance;

  // Track the row within the field
  assign odd_row = row_r[0];
  assign last_row = row_r == i_h - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_r <= '0;
      row_r  <= '0;
    end else if (take) begin
      if (i_beat.eol) begin
        pair_r <= '0;
        row_r  <= i_beat.eof ? '0 : row_r + 1'b1;
      end else begin
        pair_r <= pair_r + 1'b1;
      end
    end
  end

  // Sum each pair, repeating the last pixel of an odd row
  assign right_cb = i_beat.pv[1] ? i_beat.pix[1].c2 : i_beat.pix[0].c2;
  assign right_cr = i_beat.pv[1] ? i_beat.pix[1].c0 : i_beat.pix[0].c0;
  assign sum_cb   = WB_SUM_W'(i_beat.pix[0].c2) + WB_SUM_W'(right_cb);
  assign sum_cr   = WB_SUM_W'(i_beat.pix[0].c0) + WB_SUM_W'(right_cr);

  // Keep the pair sums of an even row for the odd row below
  // The RAM is touched only when the pipeline advances, so its read data
  // holds while the beat that needs it waits.
  assign ram_en   = take && (i_chroma == WB_CHROMA_420) && (odd_row || !last_row);

  mdp_ram_1p #(
      .WORDS(PAIRS),
      .WIDTH(2 * WB_SUM_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (!odd_row),
      .i_addr (pair_r),
      .i_wdata({sum_cb, sum_cr}),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mid_valid_r <= 1'b0;
    end else if (advance) begin
      mid_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      mid_beat_r <= i_beat;
      mid_cb_r <= sum_cb;
      mid_cr_r <= sum_cr;
      mid_quad_r <= i_chroma == WB_CHROMA_420 && odd_row;
      mid_chroma_r <= i_chroma == WB_CHROMA_422 || (i_chroma == WB_CHROMA_420 && (odd_row || last_row));
    end
  end

  // Average two or four samples, rounded
  // A last even row of a 4:2:0 field stands for both rows of its pair, which
  // reduces to the rounded average of the pair.
  assign quad_cb = QUAD_W'(mid_cb_r) + QUAD_W'(ram_rdata[WB_SUM_W+:WB_SUM_W]) + QUAD_W'(2);
  assign quad_cr = QUAD_W'(mid_cr_r) + QUAD_W'(ram_rdata[0+:WB_SUM_W]) + QUAD_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= mid_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && mid_valid_r) begin
      out_pair_r.pix    <= mid_beat_r.pix;
      out_pair_r.pv     <= mid_beat_r.pv;
      out_pair_r.sol    <= mid_beat_r.sol;
      out_pair_r.eol    <= mid_beat_r.eol;
      out_pair_r.eof    <= mid_beat_r.eof;
      out_pair_r.chroma <= mid_chroma_r;
      if (mid_quad_r) begin
        out_pair_r.cb <= COMP_W'(quad_cb >> 2);
        out_pair_r.cr <= COMP_W'(quad_cr >> 2);
      end else begin
        out_pair_r.cb <= COMP_W'((WB_SUM_W'(mid_cb_r) + WB_SUM_W'(1)) >> 1);
        out_pair_r.cr <= COMP_W'((WB_SUM_W'(mid_cr_r) + WB_SUM_W'(1)) >> 1);
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_pair  = out_pair_r;

  // Rows never pass the line store
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) take |-> 32'(pair_r) < PAIRS);

endmodule
