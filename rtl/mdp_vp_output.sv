// Video port output stage

module mdp_vp_output
  import mdp_pkg::*;
#(
    parameter int unsigned UNDERFLOW_W = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Current pair from the timing generator
    input  logic                            i_hsync_pol,
    input  logic                            i_vsync_pol,
    input  logic                            i_de_pol,
    input  logic      [     PORT_PIX_W-1:0] i_underflow_color,
    input  logic                            i_running,
    input  logic                            i_active,
    input  logic                            i_first_pair,
    input  logic                            i_last_pair,
    input  logic                            i_hsync,
    input  logic                            i_vsync,
    input  logic                            i_field,
    input  logic                            i_frame_pulse,
    input  logic      [        COORD_W-1:0] i_line,
    input  logic      [        COORD_W-1:0] i_pair,
    input  logic                            i_next_first,
    input  logic                            i_next_field,
    // Head of the port FIFO
    input  logic                            i_head_valid,
    input  logic                            i_head_header,
    input  port_pix_t [            PPC-1:0] i_head_pix,
    input  logic                            i_head_sof,
    input  logic                            i_head_field,
    input  logic      [VP_LINE_COUNT_W-1:0] i_head_tag,
    output logic                            o_head_pop,
    // Count of active lines, never cleared by a frame
    output logic      [VP_LINE_COUNT_W-1:0] o_count,
    output logic      [VP_LINE_COUNT_W-1:0] o_count_gray,
    // Underflow pixels of each line, at the end of its active area
    output logic                            o_underflow_valid,
    output logic      [    UNDERFLOW_W-1:0] o_underflow_pixels,
    // Port pins and position for the monitor
    output logic                            o_hsync,
    output logic                            o_vsync,
    output logic                            o_de,
    output logic                            o_field,
    output port_pix_t [            PPC-1:0] o_data,
    output logic                            o_frame_pulse,
    output logic                            o_active,
    output logic      [        COORD_W-1:0] o_line,
    output logic      [        COORD_W-1:0] o_pair
);

  localparam logic [UNDERFLOW_W-1:0] PAIR_PIXELS = UNDERFLOW_W'(PPC);

  typedef enum logic [1:0] {
    MODE_SKIP,
    MODE_ARMED,
    MODE_SHOW
  } mode_e;

  mode_e                           mode_r;
  mode_e                           mode_nxt;
  logic                            show;
  logic                            discard;
  logic                            head_data;
  logic                            head_hdr;
  logic      [VP_LINE_COUNT_W-1:0] tag_delta;
  logic                            tag_past;
  logic                            tag_now;
  logic      [VP_LINE_COUNT_W-1:0] count_r;
  logic      [VP_LINE_COUNT_W-1:0] count_nxt;
  logic                            count_step;
  logic                            taken_r;
  logic      [VP_LINE_COUNT_W-1:0] count_gray_r;
  logic      [    UNDERFLOW_W-1:0] line_missing_r;
  logic      [    UNDERFLOW_W-1:0] line_missing;
  logic                            underflow_valid_r;
  logic      [    UNDERFLOW_W-1:0] underflow_pixels_r;
  logic                            hsync_r;
  logic                            vsync_r;
  logic                            de_r;
  logic                            field_r;
  port_pix_t [            PPC-1:0] data_r;
  logic                            frame_pulse_r;
  logic                            active_r;
  logic      [        COORD_W-1:0] line_r;
  logic      [        COORD_W-1:0] pair_r;

  // Classify the head word against the line count
  assign head_data = i_head_valid && !i_head_header;
  assign head_hdr  = i_head_valid && i_head_header;
  assign tag_delta = i_head_tag - count_r;
  assign tag_past  = tag_delta[VP_LINE_COUNT_W-1];
  assign tag_now   = tag_delta == '0;

  // Show a line only when its header was taken before its first pair
  always_comb begin
    mode_nxt = mode_r;
    show     = 1'b0;
    discard  = 1'b0;
    if (!i_running) begin
      mode_nxt = MODE_SKIP;
      discard  = i_head_valid;
    end else begin
      if (i_first_pair) begin
        if (mode_r == MODE_ARMED && head_data) begin
          show     = 1'b1;
          mode_nxt = MODE_SHOW;
        end else begin
          mode_nxt = MODE_SKIP;
        end
      end else if (i_active && mode_r == MODE_SHOW) begin
        if (head_data) begin
          show = 1'b1;
        end else begin
          mode_nxt = MODE_SKIP;
        end
      end

      if (i_last_pair && mode_nxt == MODE_SHOW) begin
        mode_nxt = MODE_SKIP;
      end

      // Drop stale words and take the header of the next line
      if (mode_r == MODE_SKIP) begin
        if (head_data) begin
          discard = 1'b1;
        end else if (head_hdr && (tag_past || tag_now)) begin
          discard = 1'b1;
          if (tag_now && !i_first_pair) begin
            mode_nxt = MODE_ARMED;
          end
        end
      end
    end
  end

  assign o_head_pop = show || discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_SKIP;
    end else begin
      mode_r <= mode_nxt;
    end
  end

  // Step the line count once per line: at its first pair when it is missed, else
  // at its last pair. The core then stops sending a missed line at once, so its
  // words do not delay the next line's header through a short blanking.
  assign count_step = (i_first_pair && !show) || (i_last_pair && (taken_r || show));
  assign count_nxt  = count_r + VP_LINE_COUNT_W'(count_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (i_last_pair) begin
      taken_r <= 1'b0;
    end else if (i_first_pair) begin
      taken_r <= show;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      count_gray_r <= '0;
    end else begin
      count_r      <= count_nxt;
      count_gray_r <= count_nxt ^ (count_nxt >> 1);
    end
  end

  assign o_count      = count_r;
  assign o_count_gray = count_gray_r;

  // Count the pixels filled with the underflow color
  assign line_missing = (i_first_pair ? '0 : line_missing_r) + (show ? '0 : PAIR_PIXELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_missing_r     <= '0;
      underflow_valid_r  <= 1'b0;
      underflow_pixels_r <= '0;
    end else begin
      underflow_valid_r <= 1'b0;
      if (i_active) begin
        line_missing_r <= line_missing;
      end
      if (i_last_pair) begin
        underflow_valid_r  <= line_missing != '0;
        underflow_pixels_r <= line_missing;
      end
    end
  end

  assign o_underflow_valid  = underflow_valid_r;
  assign o_underflow_pixels = underflow_pixels_r;

  // Register the pins with their polarity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hsync_r       <= 1'b0;
      vsync_r       <= 1'b0;
      de_r          <= 1'b0;
      field_r       <= 1'b0;
      data_r        <= '0;
      frame_pulse_r <= 1'b0;
      active_r      <= 1'b0;
      line_r        <= '0;
      pair_r        <= '0;
    end else begin
      hsync_r       <= i_running && (i_hsync == i_hsync_pol);
      vsync_r       <= i_running && (i_vsync == i_vsync_pol);
      de_r          <= i_running && (i_active == i_de_pol);
      field_r       <= i_field;
      frame_pulse_r <= i_frame_pulse;
      active_r      <= i_active;
      line_r        <= i_line;
      pair_r        <= i_pair;
      if (!i_active) begin
        data_r <= '0;
      end else if (show) begin
        data_r <= i_head_pix;
      end else begin
        data_r <= {PPC{i_underflow_color}};
      end
    end
  end

  assign o_hsync       = hsync_r;
  assign o_vsync       = vsync_r;
  assign o_de          = de_r;
  assign o_field       = field_r;
  assign o_data        = data_r;
  assign o_frame_pulse = frame_pulse_r;
  assign o_active      = active_r;
  assign o_line        = line_r;
  assign o_pair        = pair_r;

  output_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);

  output_show_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) show |-> i_active && head_data);

  output_show_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_SHOW |-> i_running && i_active && !i_first_pair);

  output_armed_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r != MODE_ARMED && mode_nxt == MODE_ARMED |-> !i_first_pair);

  // An armed line's data comes before any later header, so no header meets an armed port
  output_armed_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_running && mode_r == MODE_ARMED |-> !head_hdr);

`ifndef SYNTHESIS
  // Track the count steps within the current active area
  logic line_stepped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      line_stepped_r <= 1'b0;
    end else if (count_step) begin
      line_stepped_r <= 1'b1;
    end
  end

  output_step_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_step |-> i_active && !line_stepped_r);

  output_step_each_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last_pair |-> line_stepped_r || count_step);
`endif

  // The line taken next is the first of its field exactly when its header says so
  output_header_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_SKIP && mode_nxt == MODE_ARMED |->
      i_head_sof == i_next_first && (!i_head_sof || i_head_field == i_next_field));

  output_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $countones(
      count_gray_r ^ $past(count_gray_r)
  ) <= 1);

  // Drive the pins from the timing generator alone, whatever the FIFO holds
  output_pins_from_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> {o_hsync, o_vsync, o_de, o_field, o_frame_pulse, o_active, o_line, o_pair} == $past(
      {i_running && (i_hsync == i_hsync_pol), i_running && (i_vsync == i_vsync_pol),
       i_running && (i_active == i_de_pol), i_field, i_frame_pulse, i_active, i_line, i_pair}
  ));

  output_shown_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r == MODE_SHOW |-> taken_r);

  output_idle_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_running |=> !o_hsync && !o_vsync && !o_de && !o_field && (o_data == '0));

endmodule
