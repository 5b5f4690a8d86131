// Write-back pixel pairs to eight-pixel beats

module mdp_wb_widen
  import mdp_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_clear,
    input  logic   i_hold,
    input  logic   i_valid,
    output logic   o_ready,
    // Start-of-line and premultiplied flags are not carried to the scaler
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t  i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   o_valid,
    input  logic   i_ready,
    output vbeat_t o_beat
);

  localparam int unsigned SLOTS = VIDEO_PPC / PPC;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic                   take;
  logic                   emit;
  logic   [   SLOT_W-1:0] slot_r;
  logic                   row_start_r;
  pix_t   [VIDEO_PPC-1:0] pix_r;
  logic   [VIDEO_PPC-1:0] pv_r;
  logic   [VIDEO_PPC-1:0] pv_next;
  logic                   out_valid_r;
  vbeat_t                 out_beat_r;

  assign o_ready = !i_hold && (!out_valid_r || i_ready);
  assign take = i_valid && o_ready;
  assign emit = take && ((slot_r == SLOT_W'(SLOTS - 1)) || i_beat.eol);

  // Collect the pairs of a beat
  always_comb begin
    pv_next = (slot_r == '0) ? '0 : pv_r;
    pv_next[PPC*slot_r+:PPC] = i_beat.pv;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_r      <= '0;
      row_start_r <= 1'b1;
    end else if (take) begin
      slot_r      <= emit ? '0 : slot_r + 1'b1;
      row_start_r <= emit ? i_beat.eol : row_start_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      pix_r[PPC*slot_r+:PPC] <= i_beat.pix;
      pv_r <= pv_next;
    end
  end

  // Hand on a full beat or a row's last one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (!out_valid_r || i_ready) begin
      out_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      out_beat_r.pix <= pix_r;
      out_beat_r.pix[PPC*slot_r+:PPC] <= i_beat.pix;
      out_beat_r.pv <= pv_next;
      out_beat_r.sol <= row_start_r;
      out_beat_r.eol <= i_beat.eol;
      out_beat_r.eof <= i_beat.eof;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

endmodule
