// Write-back crop of an unscaled source

module mdp_wb_crop
  import mdp_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic  [COORD_W-1:0] i_w,
    input  logic  [COORD_W-1:0] i_h,
    input  logic                i_valid,
    output logic                o_ready,
    // Only the field flags of the source are used, the kept window sets the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t               i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                o_valid,
    input  logic                i_ready,
    output beat_t               o_beat
);

  logic  [COORD_W-1:0] pair_r;
  logic  [COORD_W-1:0] row_r;
  logic  [COORD_W-1:0] last_pair;
  logic                take;
  logic                keep;
  logic                at_last;
  logic                out_valid_r;
  beat_t               out_beat_r;

  // Locate the pair in the source
  assign last_pair = (i_w - 1'b1) >> 1;
  assign at_last = pair_r == last_pair;
  assign keep = (row_r < i_h) && (pair_r <= last_pair);
  assign o_ready = !out_valid_r || i_ready;
  assign take = i_valid && o_ready;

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

  // Pass the kept pairs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (o_ready) begin
      out_valid_r <= take && keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && keep) begin
      out_beat_r.pix     <= i_beat.pix;
      out_beat_r.pv[0]   <= i_beat.pv[0];
      out_beat_r.pv[1]   <= i_beat.pv[1] && !(at_last && i_w[0]);
      out_beat_r.premult <= i_beat.premult;
      out_beat_r.sol     <= pair_r == '0;
      out_beat_r.eol     <= at_last;
      out_beat_r.eof     <= at_last && (row_r == i_h - 1'b1);
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

  // The source is never narrower than the kept width
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take && i_beat.eol && (row_r < i_h) |-> at_last || (pair_r > last_pair));

endmodule
