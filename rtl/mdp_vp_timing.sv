// Video port timing generator

module mdp_vp_timing
  import mdp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Settings from the core, sampled in the cycle of i_cfg_valid
    input  logic                    i_cfg_valid,
    input  port_cfg_t               i_cfg,
    output port_cfg_t               o_cfg,
    output logic                    o_running,
    // Position of the current pair, one cycle ahead of the pins
    output logic                    o_active,
    output logic                    o_first_pair,
    output logic                    o_last_pair,
    output logic                    o_hsync,
    output logic                    o_vsync,
    output logic                    o_field,
    output logic                    o_frame_pulse,
    output logic      [COORD_W-1:0] o_line,
    output logic      [COORD_W-1:0] o_pair,
    // Field and first-line flag of the next active line
    output logic                    o_next_first,
    output logic                    o_next_field,
    // Events at pair 0 of their line
    output logic                    o_commit_evt,
    output logic                    o_field_evt
);

  localparam int unsigned LINE_W = COORD_W + 2;
  localparam int unsigned PREP_W = 2;
  localparam logic [PREP_W-1:0] PREP_DONE = PREP_W'(3);

  typedef logic signed [LINE_W-1:0] line_t;

  // Vertical sync window of one field in lines and pairs, end exclusive
  typedef struct packed {
    line_t              start_line;
    line_t              end_line;
    logic [COORD_W-1:0] pair;
  } window_t;

  function automatic line_t to_line(input logic [COORD_W-1:0] value);
    return line_t'({2'b00, value});
  endfunction

  function automatic logic [COORD_W-1:0] minus_one(input logic [COORD_W-1:0] value);
    return (value == '0) ? '0 : value - COORD_W'(1);
  endfunction

  // Position at or after (line, pair)
  function automatic logic at_or_after(input logic [COORD_W-1:0] line,
                                       input logic [COORD_W-1:0] pair, input line_t bound_line,
                                       input logic [COORD_W-1:0] bound_pair);
    return (to_line(line) > bound_line) || ((to_line(line) == bound_line) && (pair >= bound_pair));
  endfunction

  function automatic logic in_window(input logic [COORD_W-1:0] line, input logic [COORD_W-1:0] pair,
                                     input window_t window);
    return at_or_after(line, pair, window.start_line, window.pair) &&
        !at_or_after(line, pair, window.end_line, window.pair);
  endfunction

  logic                      pend_r;
  port_cfg_t                 pend_cfg_r;
  logic        [ PREP_W-1:0] prep_r;
  logic                      cfg_ready;
  logic                      load;

  logic        [COORD_W-1:0] pend_ht2;
  logic        [COORD_W-1:0] pend_hs2;
  logic        [COORD_W-1:0] a_s1_r;
  line_t                     a_c_f1_r;
  line_t                     a_fevt_r;
  line_t                     a_vs_vt0_r;
  line_t                     a_ve_vt0_r;
  line_t                     a_vs_vt1_r;
  line_t                     a_ve_vt1_r;
  logic        [COORD_W-1:0] a_ht2m1_r;
  logic        [COORD_W-1:0] a_hact2m1_r;
  logic        [COORD_W-1:0] a_vactm1_r;
  logic        [COORD_W-1:0] a_vt0m1_r;
  logic        [COORD_W-1:0] a_vt1m1_r;
  logic signed [  COORD_W:0] b_s1_diff;
  logic                      b_wrap1_r;
  logic        [COORD_W-1:0] b_p1_r;
  logic                      b_c_field_r;
  logic        [COORD_W-1:0] b_c_line_r;
  logic        [COORD_W-1:0] c_c_line1_r;
  window_t                   c_own0_r;
  window_t                   c_own1_r;
  window_t                   c_wrap0_r;
  window_t                   c_wrap1_r;

  port_cfg_t                 cfg_r;
  logic                      running_r;
  logic        [COORD_W-1:0] ht2m1_r;
  logic        [COORD_W-1:0] hact2m1_r;
  logic        [COORD_W-1:0] vactm1_r;
  logic        [COORD_W-1:0] vt0m1_r;
  logic        [COORD_W-1:0] vt1m1_r;
  logic                      c_field_r;
  logic        [COORD_W-1:0] c_line_r;
  line_t                     fevt_line_r;
  window_t     [        1:0] own_r;
  window_t     [        1:0] wrap_r;

  logic        [COORD_W-1:0] h_r;
  logic        [COORD_W-1:0] v_r;
  logic                      field_r;
  logic                      next_first_r;
  logic                      next_field_r;
  logic                      line_end;
  logic                      field_end;
  logic                      h_active;
  logic                      v_active;
  logic        [COORD_W-1:0] hact2;
  logic        [COORD_W-1:0] hs2;
  logic        [COORD_W-1:0] he2;

  // Hold arrived settings until they are loaded
  always_ff @(posedge i_clk) begin
    if (i_cfg_valid) begin
      pend_cfg_r <= i_cfg;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
      prep_r <= '0;
    end else if (i_cfg_valid) begin
      pend_r <= 1'b1;
      prep_r <= '0;
    end else begin
      if (load) begin
        pend_r <= 1'b0;
      end
      if (prep_r != PREP_DONE) begin
        prep_r <= prep_r + PREP_W'(1);
      end
    end
  end

  assign cfg_ready = pend_r && (prep_r == PREP_DONE);

  // Derive the loaded values in three register steps
  assign pend_ht2  = pend_cfg_r.htotal >> 1;
  assign pend_hs2  = pend_cfg_r.hsync_start >> 1;

  always_ff @(posedge i_clk) begin
    a_s1_r      <= pend_hs2 + (pend_cfg_r.htotal >> 2);
    a_c_f1_r    <= to_line(pend_cfg_r.commit_line) - to_line(pend_cfg_r.vtotal0);
    a_fevt_r    <= to_line(pend_cfg_r.commit_line) - to_line(pend_cfg_r.vtotal1);
    a_vs_vt0_r  <= to_line(pend_cfg_r.vsync_start) - to_line(pend_cfg_r.vtotal0);
    a_ve_vt0_r  <= to_line(pend_cfg_r.vsync_end) - to_line(pend_cfg_r.vtotal0);
    a_vs_vt1_r  <= to_line(pend_cfg_r.vsync_start) - to_line(pend_cfg_r.vtotal1);
    a_ve_vt1_r  <= to_line(pend_cfg_r.vsync_end) - to_line(pend_cfg_r.vtotal1);
    a_ht2m1_r   <= minus_one(pend_ht2);
    a_hact2m1_r <= minus_one(pend_cfg_r.hact >> 1);
    a_vactm1_r  <= minus_one(pend_cfg_r.vact);
    a_vt0m1_r   <= minus_one(pend_cfg_r.vtotal0);
    a_vt1m1_r   <= minus_one(pend_cfg_r.vtotal1);
  end

  assign b_s1_diff = $signed({1'b0, a_s1_r}) - $signed({1'b0, pend_ht2});

  always_ff @(posedge i_clk) begin
    b_wrap1_r <= !b_s1_diff[COORD_W];
    b_p1_r <= b_s1_diff[COORD_W] ? a_s1_r : b_s1_diff[COORD_W-1:0];
    b_c_field_r <= pend_cfg_r.interlaced && !a_c_f1_r[LINE_W-1];
    b_c_line_r  <= (pend_cfg_r.interlaced && !a_c_f1_r[LINE_W-1]) ? a_c_f1_r[COORD_W-1:0] :
        pend_cfg_r.commit_line;
  end

  // Field 1 starts half a line later, which can push its window one line down
  always_ff @(posedge i_clk) begin
    c_c_line1_r          <= b_c_line_r + COORD_W'(1);
    c_own0_r.start_line  <= to_line(pend_cfg_r.vsync_start);
    c_own0_r.end_line    <= to_line(pend_cfg_r.vsync_end);
    c_own0_r.pair        <= pend_hs2;
    c_own1_r.start_line  <= to_line(pend_cfg_r.vsync_start) + line_t'(b_wrap1_r);
    c_own1_r.end_line    <= to_line(pend_cfg_r.vsync_end) + line_t'(b_wrap1_r);
    c_own1_r.pair        <= b_p1_r;
    c_wrap1_r.start_line <= a_vs_vt0_r;
    c_wrap1_r.end_line   <= a_ve_vt0_r;
    c_wrap1_r.pair       <= pend_hs2;
    if (pend_cfg_r.interlaced) begin
      c_wrap0_r.start_line <= a_vs_vt1_r + line_t'(b_wrap1_r);
      c_wrap0_r.end_line   <= a_ve_vt1_r + line_t'(b_wrap1_r);
      c_wrap0_r.pair       <= b_p1_r;
    end else begin
      c_wrap0_r.start_line <= a_vs_vt0_r;
      c_wrap0_r.end_line   <= a_ve_vt0_r;
      c_wrap0_r.pair       <= pend_hs2;
    end
  end

  // Load at once when idle, else at the end of the line
  assign line_end  = h_r >= ht2m1_r;
  assign field_end = v_r >= (field_r ? vt1m1_r : vt0m1_r);
  assign load      = cfg_ready && (!running_r || line_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r       <= '0;
      ht2m1_r     <= '0;
      hact2m1_r   <= '0;
      vactm1_r    <= '0;
      vt0m1_r     <= '0;
      vt1m1_r     <= '0;
      c_field_r   <= 1'b0;
      c_line_r    <= '0;
      fevt_line_r <= '0;
      own_r       <= '0;
      wrap_r      <= '0;
    end else if (load) begin
      cfg_r       <= pend_cfg_r;
      ht2m1_r     <= a_ht2m1_r;
      hact2m1_r   <= a_hact2m1_r;
      vactm1_r    <= a_vactm1_r;
      vt0m1_r     <= a_vt0m1_r;
      vt1m1_r     <= a_vt1m1_r;
      c_field_r   <= b_c_field_r;
      c_line_r    <= b_c_line_r;
      fevt_line_r <= a_fevt_r;
      own_r       <= {c_own1_r, c_own0_r};
      wrap_r      <= {c_wrap1_r, c_wrap0_r};
    end
  end

  // Step the pair, line and field counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      h_r       <= '0;
      v_r       <= '0;
      field_r   <= 1'b0;
    end else if (load) begin
      running_r <= pend_cfg_r.enable;
      h_r       <= '0;
      if (!pend_cfg_r.enable) begin
        v_r     <= '0;
        field_r <= 1'b0;
      end else begin
        v_r     <= running_r ? c_c_line1_r : b_c_line_r;
        field_r <= b_c_field_r;
      end
    end else if (running_r) begin
      if (!line_end) begin
        h_r <= h_r + COORD_W'(1);
      end else begin
        h_r <= '0;
        if (!field_end) begin
          v_r <= v_r + COORD_W'(1);
        end else begin
          v_r     <= '0;
          field_r <= cfg_r.interlaced && !field_r;
        end
      end
    end
  end

  // Decode the current pair
  assign hact2 = cfg_r.hact >> 1;
  assign hs2 = cfg_r.hsync_start >> 1;
  assign he2 = cfg_r.hsync_end >> 1;
  assign h_active = h_r < hact2;
  assign v_active = v_r < cfg_r.vact;

  assign o_cfg = cfg_r;
  assign o_running = running_r;
  assign o_active = running_r && h_active && v_active;
  assign o_first_pair = o_active && (h_r == '0);
  assign o_last_pair = o_active && (h_r == hact2m1_r);
  assign o_hsync = running_r && (h_r >= hs2) && (h_r < he2);
  assign o_vsync = running_r && (in_window(
      v_r, h_r, own_r[field_r]
  ) || in_window(
      v_r, h_r, wrap_r[field_r]
  ));
  assign o_field = running_r && field_r;
  assign o_frame_pulse = running_r && (v_r == '0) && (h_r == '0);
  assign o_line = v_r;
  assign o_pair = h_r;

  // Send events at pair 0 of the commit line and of the field-1 start line
  assign o_commit_evt = running_r && (h_r == '0) && (field_r == c_field_r) && (v_r == c_line_r);
  assign o_field_evt = running_r && cfg_r.interlaced && (h_r == '0) && !field_r && (to_line(
      v_r
  ) == fevt_line_r);

  // Track which line of which field is displayed next, from the first pair of the current one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_first_r <= 1'b1;
      next_field_r <= 1'b0;
    end else if (load) begin
      next_first_r <= 1'b1;
      next_field_r <= pend_cfg_r.interlaced && !b_c_field_r;
    end else if (o_first_pair) begin
      if (v_r >= vactm1_r) begin
        next_first_r <= 1'b1;
        next_field_r <= cfg_r.interlaced && !field_r;
      end else begin
        next_first_r <= 1'b0;
        next_field_r <= field_r;
      end
    end
  end

  assign o_next_first = next_first_r;
  assign o_next_field = next_field_r;

  timing_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> pend_r && (prep_r == PREP_DONE));

  timing_pair_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> h_r <= ht2m1_r);

  timing_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit_evt && o_field_evt));

  // The checker puts both event lines below the active area
  timing_events_in_blanking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_evt || o_field_evt |-> !v_active);

  timing_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !running_r |-> !o_active && !o_hsync && !o_vsync && !o_field && !o_commit_evt);

endmodule
