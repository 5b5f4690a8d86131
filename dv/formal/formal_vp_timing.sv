// Port timing of two ports fed from different FIFOs

package formal_vp_timing_pkg;
  import mdp_pkg::*;

  localparam int unsigned LINE_W = COORD_W + 2;

  typedef logic signed [LINE_W-1:0] line_t;

  typedef struct packed {
    line_t              start_line;
    line_t              end_line;
    logic [COORD_W-1:0] pair;
  } window_t;

  // Registers of the timing generator, in the groups that settle together
  typedef struct packed {
    logic       pend;
    logic [1:0] prep;
  } load_t;

  typedef struct packed {
    logic [COORD_W-1:0] s1;
    line_t              c_f1;
    line_t              fevt;
    line_t              vs_vt0;
    line_t              ve_vt0;
    line_t              vs_vt1;
    line_t              ve_vt1;
    logic [COORD_W-1:0] ht2m1;
    logic [COORD_W-1:0] hact2m1;
    logic [COORD_W-1:0] vactm1;
    logic [COORD_W-1:0] vt0m1;
    logic [COORD_W-1:0] vt1m1;
  } stage_a_t;

  typedef struct packed {
    logic               wrap1;
    logic [COORD_W-1:0] p1;
    logic               c_field;
    logic [COORD_W-1:0] c_line;
  } stage_b_t;

  typedef struct packed {
    logic [COORD_W-1:0] c_line1;
    window_t            own0;
    window_t            own1;
    window_t            wrap0;
    window_t            wrap1;
  } stage_c_t;

  typedef struct packed {
    port_cfg_t          cfg;
    logic               running;
    logic [COORD_W-1:0] ht2m1;
    logic [COORD_W-1:0] hact2m1;
    logic [COORD_W-1:0] vactm1;
    logic [COORD_W-1:0] vt0m1;
    logic [COORD_W-1:0] vt1m1;
    logic               c_field;
    logic [COORD_W-1:0] c_line;
    line_t              fevt_line;
    window_t [1:0]      own;
    window_t [1:0]      wrap;
    logic [COORD_W-1:0] h;
    logic [COORD_W-1:0] v;
    logic               field;
    logic               next_first;
    logic               next_field;
  } live_t;

  // Registers of the output stage
  typedef struct packed {
    logic [1:0] mode;
    logic       taken;
  } output_t;

  localparam logic [1:0] MODE_SHOW = 2'd2;

  // Timing and commit-line rules of the checker
  function automatic logic checked(input port_cfg_t cfg);
    logic ok;
    ok = (cfg.hact[0] == 1'b0) && (cfg.htotal[0] == 1'b0) && (cfg.hsync_start[0] == 1'b0) &&
        (cfg.hsync_end[0] == 1'b0);
    ok = ok && (cfg.hact >= 2) && (cfg.hact <= COORD_W'(MAX_LINE_PIXELS));
    ok = ok && (32'(cfg.htotal) >= 32'(cfg.hact) + 2) && (cfg.htotal >= 128);
    ok = ok && (cfg.hact <= cfg.hsync_start) && (cfg.hsync_start < cfg.hsync_end) &&
        (cfg.hsync_end <= cfg.htotal);
    ok = ok && (cfg.vact >= 1) && (cfg.vact < cfg.vtotal0);
    ok = ok && (cfg.vsync_start < cfg.vsync_end) && (cfg.vsync_end <= cfg.vtotal0);
    if (!cfg.interlaced) begin
      ok = ok && (cfg.vact <= cfg.commit_line) && (32'(cfg.commit_line) + 4 <= 32'(cfg.vtotal0));
    end else begin
      ok = ok && (cfg.vact < cfg.vtotal1) && (cfg.htotal[1:0] == 2'b00);
      ok = ok && (32'(cfg.vtotal0) + 32'(cfg.vact) <= 32'(cfg.commit_line));
      ok = ok && (32'(cfg.commit_line) + 4 <= 32'(cfg.vtotal0) + 32'(cfg.vtotal1));
      ok = ok && (32'(cfg.commit_line) >= 32'(cfg.vtotal1) + 32'(cfg.vact));
    end
    return ok;
  endfunction

  function automatic logic [COORD_W-1:0] minus_one(input logic [COORD_W-1:0] value);
    return (value == '0) ? '0 : value - COORD_W'(1);
  endfunction

endpackage

module formal_vp_timing
  import mdp_pkg::*;
  import formal_vp_timing_pkg::*;
#(
    parameter bit CHECKED = 1'b0
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_cfg_valid,
    input port_cfg_t                            i_cfg,
    // Head of each copy's FIFO
    input logic      [1:0]                      i_head_valid,
    input logic      [1:0]                      i_head_header,
    input port_pix_t [1:0][            PPC-1:0] i_head_pix,
    input logic      [1:0]                      i_head_sof,
    input logic      [1:0]                      i_head_field,
    input logic      [1:0][VP_LINE_COUNT_W-1:0] i_head_tag,
    // Registers of each timing generator, tied to them by the proof script
    input load_t     [1:0]                      i_load,
    input port_cfg_t [1:0]                      i_pend_cfg,
    input stage_a_t  [1:0]                      i_stage_a,
    input stage_b_t  [1:0]                      i_stage_b,
    input stage_c_t  [1:0]                      i_stage_c,
    input live_t     [1:0]                      i_live,
    input output_t   [1:0]                      i_output
);

  // Timing generators
  port_cfg_t [1:0]                      cfg;
  logic      [1:0]                      running;
  logic      [1:0]                      active;
  logic      [1:0]                      first_pair;
  logic      [1:0]                      last_pair;
  logic      [1:0]                      hsync;
  logic      [1:0]                      vsync;
  logic      [1:0]                      field;
  logic      [1:0]                      frame_pulse;
  logic      [1:0][        COORD_W-1:0] line;
  logic      [1:0][        COORD_W-1:0] pair;
  logic      [1:0]                      next_first;
  logic      [1:0]                      next_field;
  logic      [1:0]                      commit_evt;
  logic      [1:0]                      field_evt;

  // Output stages
  logic      [1:0]                      head_pop;
  logic      [1:0][VP_LINE_COUNT_W-1:0] count;
  logic      [1:0][VP_LINE_COUNT_W-1:0] count_gray;
  logic      [1:0]                      underflow_valid;
  logic      [1:0][               15:0] underflow_pixels;
  logic      [1:0]                      pin_hsync;
  logic      [1:0]                      pin_vsync;
  logic      [1:0]                      pin_de;
  logic      [1:0]                      pin_field;
  port_pix_t [1:0][            PPC-1:0] pin_data;
  logic      [1:0]                      pin_frame_pulse;
  logic      [1:0]                      pin_active;
  logic      [1:0][        COORD_W-1:0] pin_line;
  logic      [1:0][        COORD_W-1:0] pin_pair;

  logic                                 started_r = 1'b0;
  logic      [2:0]                      age_r = '0;
  logic      [1:0]                      taken;
  logic      [1:0]                      shown;
  logic                                 pending_line;
  logic                                 running_line;

  // Copy 0
  mdp_vp_timing u_timing0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_valid  (i_cfg_valid),
      .i_cfg        (i_cfg),
      .o_cfg        (cfg[0]),
      .o_running    (running[0]),
      .o_active     (active[0]),
      .o_first_pair (first_pair[0]),
      .o_last_pair  (last_pair[0]),
      .o_hsync      (hsync[0]),
      .o_vsync      (vsync[0]),
      .o_field      (field[0]),
      .o_frame_pulse(frame_pulse[0]),
      .o_line       (line[0]),
      .o_pair       (pair[0]),
      .o_next_first (next_first[0]),
      .o_next_field (next_field[0]),
      .o_commit_evt (commit_evt[0]),
      .o_field_evt  (field_evt[0])
  );

  mdp_vp_output u_output0 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_hsync_pol       (cfg[0].hsync_pol),
      .i_vsync_pol       (cfg[0].vsync_pol),
      .i_de_pol          (cfg[0].de_pol),
      .i_underflow_color (cfg[0].underflow_color),
      .i_running         (running[0]),
      .i_active          (active[0]),
      .i_first_pair      (first_pair[0]),
      .i_last_pair       (last_pair[0]),
      .i_hsync           (hsync[0]),
      .i_vsync           (vsync[0]),
      .i_field           (field[0]),
      .i_frame_pulse     (frame_pulse[0]),
      .i_line            (line[0]),
      .i_pair            (pair[0]),
      .i_next_first      (next_first[0]),
      .i_next_field      (next_field[0]),
      .i_head_valid      (i_head_valid[0]),
      .i_head_header     (i_head_header[0]),
      .i_head_pix        (i_head_pix[0]),
      .i_head_sof        (i_head_sof[0]),
      .i_head_field      (i_head_field[0]),
      .i_head_tag        (i_head_tag[0]),
      .o_head_pop        (head_pop[0]),
      .o_count           (count[0]),
      .o_count_gray      (count_gray[0]),
      .o_underflow_valid (underflow_valid[0]),
      .o_underflow_pixels(underflow_pixels[0]),
      .o_hsync           (pin_hsync[0]),
      .o_vsync           (pin_vsync[0]),
      .o_de              (pin_de[0]),
      .o_field           (pin_field[0]),
      .o_data            (pin_data[0]),
      .o_frame_pulse     (pin_frame_pulse[0]),
      .o_active          (pin_active[0]),
      .o_line            (pin_line[0]),
      .o_pair            (pin_pair[0])
  );

  // Copy 1
  mdp_vp_timing u_timing1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_valid  (i_cfg_valid),
      .i_cfg        (i_cfg),
      .o_cfg        (cfg[1]),
      .o_running    (running[1]),
      .o_active     (active[1]),
      .o_first_pair (first_pair[1]),
      .o_last_pair  (last_pair[1]),
      .o_hsync      (hsync[1]),
      .o_vsync      (vsync[1]),
      .o_field      (field[1]),
      .o_frame_pulse(frame_pulse[1]),
      .o_line       (line[1]),
      .o_pair       (pair[1]),
      .o_next_first (next_first[1]),
      .o_next_field (next_field[1]),
      .o_commit_evt (commit_evt[1]),
      .o_field_evt  (field_evt[1])
  );

  mdp_vp_output u_output1 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_hsync_pol       (cfg[1].hsync_pol),
      .i_vsync_pol       (cfg[1].vsync_pol),
      .i_de_pol          (cfg[1].de_pol),
      .i_underflow_color (cfg[1].underflow_color),
      .i_running         (running[1]),
      .i_active          (active[1]),
      .i_first_pair      (first_pair[1]),
      .i_last_pair       (last_pair[1]),
      .i_hsync           (hsync[1]),
      .i_vsync           (vsync[1]),
      .i_field           (field[1]),
      .i_frame_pulse     (frame_pulse[1]),
      .i_line            (line[1]),
      .i_pair            (pair[1]),
      .i_next_first      (next_first[1]),
      .i_next_field      (next_field[1]),
      .i_head_valid      (i_head_valid[1]),
      .i_head_header     (i_head_header[1]),
      .i_head_pix        (i_head_pix[1]),
      .i_head_sof        (i_head_sof[1]),
      .i_head_field      (i_head_field[1]),
      .i_head_tag        (i_head_tag[1]),
      .o_head_pop        (head_pop[1]),
      .o_count           (count[1]),
      .o_count_gray      (count_gray[1]),
      .o_underflow_valid (underflow_valid[1]),
      .o_underflow_pixels(underflow_pixels[1]),
      .o_hsync           (pin_hsync[1]),
      .o_vsync           (pin_vsync[1]),
      .o_de              (pin_de[1]),
      .o_field           (pin_field[1]),
      .o_data            (pin_data[1]),
      .o_frame_pulse     (pin_frame_pulse[1]),
      .o_active          (pin_active[1]),
      .o_line            (pin_line[1]),
      .o_pair            (pin_pair[1])
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Pass enabled settings through the checker's timing and commit-line rules
  always_comb begin
    if (CHECKED && i_cfg_valid && i_cfg.enable) begin
      assume (checked(i_cfg));
    end
  end

  // Count the cycles since the first settings arrived
  // Registers without a reset hold the same values from then on, one
  // pipeline step later each.
  always_ff @(posedge i_clk) begin
    if ((i_cfg_valid || age_r != '0) && age_r < 3'd4) begin
      age_r <= age_r + 1'b1;
    end
  end

  // Check that both timing generators hold the same state
  always_comb begin
    if (started_r) begin
      same_load : assert (i_load[0] == i_load[1]);
      same_live : assert (i_live[0] == i_live[1]);
      pending_after_arrival : assert (!i_load[0].pend || age_r > 3'(i_load[0].prep));
      if (age_r >= 3'd1) begin
        same_pending : assert (i_pend_cfg[0] == i_pend_cfg[1]);
      end
      if (age_r >= 3'd2) begin
        same_stage_a : assert (i_stage_a[0] == i_stage_a[1]);
      end
      if (age_r >= 3'd3) begin
        same_stage_b : assert (i_stage_b[0] == i_stage_b[1]);
      end
      if (age_r >= 3'd4) begin
        same_stage_c : assert (i_stage_c[0] == i_stage_c[1]);
      end
    end
  end

  // Check the pins, monitor position and events against the other copy
  always_comb begin
    if (started_r) begin
      same_hsync : assert (pin_hsync[0] == pin_hsync[1]);
      same_vsync : assert (pin_vsync[0] == pin_vsync[1]);
      same_de : assert (pin_de[0] == pin_de[1]);
      same_field : assert (pin_field[0] == pin_field[1]);
      same_frame_pulse : assert (pin_frame_pulse[0] == pin_frame_pulse[1]);
      same_active : assert (pin_active[0] == pin_active[1]);
      same_line : assert (pin_line[0] == pin_line[1]);
      same_pair : assert (pin_pair[0] == pin_pair[1]);
      same_settings : assert (cfg[0] == cfg[1]);
      same_running : assert (running[0] == running[1]);
      same_timing :
      assert ({active[0], first_pair[0], last_pair[0], next_first[0], next_field[0]} ==
          {active[1], first_pair[1], last_pair[1], next_first[1], next_field[1]});
      same_commit_event : assert (commit_evt[0] == commit_evt[1]);
      same_field_event : assert (field_evt[0] == field_evt[1]);
    end
  end

  // Check the line count outside the active area
  // A shown line steps the count at its last pair and a missed one at its
  // first, so within a line the counts differ by the line taken.
  assign taken = {i_output[1].taken, i_output[0].taken};
  assign shown = {i_output[1].mode == MODE_SHOW, i_output[0].mode == MODE_SHOW};
  assign pending_line = {i_stage_a[0].ht2m1, i_stage_a[0].hact2m1} == {minus_one(
      i_pend_cfg[0].htotal >> 1
  ), minus_one(
      i_pend_cfg[0].hact >> 1
  )};
  assign running_line = {i_live[0].ht2m1, i_live[0].hact2m1} == {minus_one(
      i_live[0].cfg.htotal >> 1
  ), minus_one(
      i_live[0].cfg.hact >> 1
  )};

  always_comb begin
    if (CHECKED && started_r) begin
      same_count : assert (active[0] || count[0] == count[1]);
      same_count_and_taken :
      assert (count[0] + VP_LINE_COUNT_W'(taken[0]) == count[1] + VP_LINE_COUNT_W'(taken[1]));
      taken_in_line : assert (taken == '0 || (active[0] && !first_pair[0]));
      taken_when_shown : assert ((shown & ~taken) == '0);
      pending_checked : assert (!i_load[0].pend || !i_pend_cfg[0].enable || checked(i_pend_cfg[0]));
      pending_stage_a : assert (!i_load[0].pend || i_load[0].prep == '0 || pending_line);
      if (i_live[0].running) begin
        running_checked : assert (i_live[0].cfg.enable && checked(i_live[0].cfg));
        running_in_line : assert (running_line && i_live[0].h <= i_live[0].ht2m1);
      end
    end
  end

endmodule
