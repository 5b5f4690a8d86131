// Checker rules of one output

module mdp_regs_check_out
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_sum,
    input  logic     i_compare,
    // Only the timing fields of the bank are checked
    // verilator lint_off UNUSEDSIGNAL
    input  out_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic     o_fail_timing,
    output logic     o_fail_commit_line
);

  localparam int unsigned LINE_W = COORD_W + 2;

  logic [COORD_W:0] hact_min_total_r;
  logic signed [LINE_W-1:0] last_line_r;
  logic signed [LINE_W-1:0] field1_first_r;
  logic signed [LINE_W-1:0] field1_last_r;
  logic signed [LINE_W-1:0] field1_offset_r;

  // Form the sums
  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      hact_min_total_r <= {1'b0, i_cfg.port.hact} + (COORD_W + 1)'(2);
      last_line_r <= LINE_W'(i_cfg.port.vtotal0) - LINE_W'(COMMIT_LEAD_MIN);
      field1_first_r <= LINE_W'(i_cfg.port.vtotal0) + LINE_W'(i_cfg.port.vact);
      field1_last_r    <= LINE_W'(i_cfg.port.vtotal0) + LINE_W'(i_cfg.port.vtotal1) -
          LINE_W'(COMMIT_LEAD_MIN);
      field1_offset_r <= LINE_W'(i_cfg.port.commit_line) - LINE_W'(i_cfg.port.vtotal1);
    end
  end

  // Compare
  // The bank cannot change while the checker runs, so this step reads it
  // directly.
  always_ff @(posedge i_clk) begin
    if (i_compare) begin
      o_fail_timing <= i_cfg.port.hact[0] || i_cfg.port.htotal[0] || i_cfg.port.hsync_start[0] ||
          i_cfg.port.hsync_end[0] || (i_cfg.port.hact < COORD_W'(2)) ||
          (i_cfg.port.hact > COORD_W'(MAX_LINE_PIXELS)) ||
          ({1'b0, i_cfg.port.htotal} < hact_min_total_r) ||
          (i_cfg.port.htotal < COORD_W'(HTOTAL_MIN)) || (i_cfg.port.hsync_start < i_cfg.port.hact) ||
          (i_cfg.port.hsync_end <= i_cfg.port.hsync_start) || (i_cfg.port.hsync_end > i_cfg.port.htotal) ||
          (i_cfg.port.vact == '0) || (i_cfg.port.vact >= i_cfg.port.vtotal0) ||
          (i_cfg.port.vsync_end <= i_cfg.port.vsync_start) || (i_cfg.port.vsync_end > i_cfg.port.vtotal0) ||
          (i_cfg.port.interlaced && ((i_cfg.port.vact >= i_cfg.port.vtotal1) || i_cfg.port.htotal[1])) ||
          ((i_cfg.port.hact >> 1) > i_cfg.line_budget);
      if (i_cfg.port.interlaced) begin
        o_fail_commit_line <= (signed'(LINE_W'(i_cfg.port.commit_line)) < field1_first_r) ||
            (signed'(LINE_W'(i_cfg.port.commit_line)) > field1_last_r) ||
            (field1_offset_r < signed'(LINE_W'(i_cfg.port.vact)));
      end else begin
        o_fail_commit_line <= (i_cfg.port.commit_line < i_cfg.port.vact) ||
            (signed'(LINE_W'(i_cfg.port.commit_line)) > last_line_r);
      end
    end
  end

endmodule
