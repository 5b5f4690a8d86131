// Video port

module mdp_vp
  import mdp_pkg::*;
#(
    parameter int unsigned UNDERFLOW_W = 16
) (
    // Core side
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  out_cfg_t                     i_out_cfg,
    input  logic                         i_port_cfg_send,
    input  logic                         i_frame_start,
    input  logic                         i_frame_field,
    input  logic                         i_valid,
    output logic                         o_ready,
    input  port_beat_t                   i_beat,
    output logic                         o_commit_evt,
    output logic                         o_field_evt,
    output logic                         o_port_running,
    output logic                         o_underflow_valid,
    output logic       [UNDERFLOW_W-1:0] o_underflow_pixels,
    // Port side
    input  logic                         i_vp_clk,
    input  logic                         i_vp_rst_n,
    output logic                         o_hsync,
    output logic                         o_vsync,
    output logic                         o_de,
    output logic                         o_field,
    output port_pix_t  [        PPC-1:0] o_data,
    output port_cfg_t                    o_port_cfg,
    output logic                         o_frame_pulse,
    output logic                         o_active,
    output logic       [    COORD_W-1:0] o_line,
    output logic       [    COORD_W-1:0] o_pair
);

  localparam int unsigned CNT_W = VP_LINE_COUNT_W;
  localparam int unsigned PIX_BITS = PPC * PORT_PIX_W;
  localparam int unsigned FIFO_W = PIX_BITS + 1;
  localparam int unsigned FIFO_LEVEL_W = $clog2(VP_FIFO_DEPTH) + 1;
  localparam int unsigned EVT_W = CNT_W + 1;
  localparam int unsigned HDR_PAD_W = PIX_BITS - CNT_W - 2;
  localparam int unsigned EVT_WAIT_PAIRS = 8;

  // Crossing resets
  logic                         core_link_ok;
  logic                         port_link_ok;

  // Settings transfer
  logic                         link_ok_q_r;
  logic                         send_pending_r;
  logic                         send_request;
  logic                         send_fire;
  logic                         cfg_busy;
  logic                         cfg_arrive;
  port_cfg_t                    cfg_word;

  // Port timing and output
  port_cfg_t                    port_cfg;
  port_cfg_t                    port_cfg_r;
  logic                         running;
  logic                         active;
  logic                         first_pair;
  logic                         last_pair;
  logic                         hsync;
  logic                         vsync;
  logic                         field;
  logic                         frame_pulse;
  logic      [     COORD_W-1:0] line;
  logic      [     COORD_W-1:0] pair;
  logic                         next_first;
  logic                         next_field;
  logic                         commit_line;
  logic                         field_line;
  logic      [       CNT_W-1:0] count;
  logic      [       CNT_W-1:0] count_gray;
  logic      [       CNT_W-1:0] core_count_gray;
  logic                         core_running;

  // Events to the core
  logic                         evt_pending_r;
  logic      [       EVT_W-1:0] evt_data_r;
  logic                         evt_fire;
  logic                         evt_busy;
  logic                         evt_arrive;
  logic      [       EVT_W-1:0] evt_word;

  // Underflow counts to the core
  logic                         line_underflow_valid;
  logic      [ UNDERFLOW_W-1:0] line_underflow_pixels;
  logic      [ UNDERFLOW_W-1:0] uf_acc_r;
  logic      [   UNDERFLOW_W:0] uf_sum;
  logic                         uf_fire;
  logic                         uf_busy;

  // Port FIFO
  logic                         wr_valid;
  logic                         wr_ready;
  logic                         wr_header;
  port_pix_t [         PPC-1:0] wr_pix;
  logic                         wr_sof;
  logic                         wr_field;
  logic      [       CNT_W-1:0] wr_tag;
  logic      [      FIFO_W-1:0] wr_word;
  logic                         rd_valid;
  logic                         rd_pop;
  logic      [      FIFO_W-1:0] rd_word;
  logic      [FIFO_LEVEL_W-1:0] wr_level;
  logic      [FIFO_LEVEL_W-1:0] rd_level;
  logic                         unused_cfg;

  assign unused_cfg = ^{i_out_cfg.line_budget, i_out_cfg.bg_color, i_out_cfg.bg_alpha,
                        i_out_cfg.csc_en, i_out_cfg.gamma_en, i_out_cfg.dither, i_out_cfg.csc,
                        i_beat.eof};

  // Hold the crossing logic of both sides while either is reset
  mdp_reset_sync u_link (
      .i_a_clk   (i_clk),
      .i_a_rst_n (i_rst_n),
      .i_b_clk   (i_vp_clk),
      .i_b_rst_n (i_vp_rst_n),
      .o_a_xrst_n(core_link_ok),
      .o_b_xrst_n(port_link_ok)
  );

  // Send settings on request and again when the port leaves reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_ok_q_r <= 1'b0;
    end else begin
      link_ok_q_r <= core_link_ok;
    end
  end

  assign send_request = send_pending_r || i_port_cfg_send ||
      (core_link_ok && !link_ok_q_r && i_out_cfg.port.enable);
  assign send_fire = send_request && !cfg_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_pending_r <= 1'b0;
    end else begin
      send_pending_r <= send_request && !send_fire;
    end
  end

  mdp_word_sync #(
      .WIDTH($bits(port_cfg_t))
  ) u_cfg_sync (
      .i_src_clk  (i_clk),
      .i_src_rst_n(i_rst_n),
      .i_src_send (send_fire),
      .i_src_word (i_out_cfg.port),
      .o_src_busy (cfg_busy),
      .i_dst_clk  (i_vp_clk),
      .i_dst_rst_n(i_vp_rst_n),
      .o_dst_valid(cfg_arrive),
      .o_dst_word (cfg_word)
  );

  // Generate the port timing
  mdp_vp_timing u_timing (
      .i_clk        (i_vp_clk),
      .i_rst_n      (i_vp_rst_n),
      .i_cfg_valid  (cfg_arrive),
      .i_cfg        (cfg_word),
      .o_cfg        (port_cfg),
      .o_running    (running),
      .o_active     (active),
      .o_first_pair (first_pair),
      .o_last_pair  (last_pair),
      .o_hsync      (hsync),
      .o_vsync      (vsync),
      .o_field      (field),
      .o_frame_pulse(frame_pulse),
      .o_line       (line),
      .o_pair       (pair),
      .o_next_first (next_first),
      .o_next_field (next_field),
      .o_commit_evt (commit_line),
      .o_field_evt  (field_line)
  );

  // Delay the settings by a cycle to line them up with the pins
  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      port_cfg_r <= '0;
    end else begin
      port_cfg_r <= port_cfg;
    end
  end

  assign o_port_cfg = port_cfg_r;

  // Put a header word before every line in the port FIFO
  assign wr_word = wr_header ? {1'b1, {HDR_PAD_W{1'b0}}, wr_sof, wr_field, wr_tag} : {1'b0, wr_pix};

  mdp_afifo #(
      .WIDTH(FIFO_W),
      .DEPTH(VP_FIFO_DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_word),
      .o_wr_level(wr_level),
      .i_rd_clk  (i_vp_clk),
      .i_rd_rst_n(i_vp_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_pop),
      .o_rd_data (rd_word),
      .o_rd_level(rd_level)
  );

  mdp_vp_output #(
      .UNDERFLOW_W(UNDERFLOW_W)
  ) u_output (
      .i_clk             (i_vp_clk),
      .i_rst_n           (i_vp_rst_n),
      .i_hsync_pol       (port_cfg.hsync_pol),
      .i_vsync_pol       (port_cfg.vsync_pol),
      .i_de_pol          (port_cfg.de_pol),
      .i_underflow_color (port_cfg.underflow_color),
      .i_running         (running),
      .i_active          (active),
      .i_first_pair      (first_pair),
      .i_last_pair       (last_pair),
      .i_hsync           (hsync),
      .i_vsync           (vsync),
      .i_field           (field),
      .i_frame_pulse     (frame_pulse),
      .i_line            (line),
      .i_pair            (pair),
      .i_next_first      (next_first),
      .i_next_field      (next_field),
      .i_head_valid      (rd_valid),
      .i_head_header     (rd_word[PIX_BITS]),
      .i_head_pix        (rd_word[PIX_BITS-1:0]),
      .i_head_sof        (rd_word[CNT_W+1]),
      .i_head_field      (rd_word[CNT_W]),
      .i_head_tag        (rd_word[CNT_W-1:0]),
      .o_head_pop        (rd_pop),
      .o_count           (count),
      .o_count_gray      (count_gray),
      .o_underflow_valid (line_underflow_valid),
      .o_underflow_pixels(line_underflow_pixels),
      .o_hsync           (o_hsync),
      .o_vsync           (o_vsync),
      .o_de              (o_de),
      .o_field           (o_field),
      .o_data            (o_data),
      .o_frame_pulse     (o_frame_pulse),
      .o_active          (o_active),
      .o_line            (o_line),
      .o_pair            (o_pair)
  );

  // Queue an event while the crossing is busy, for a few pairs at most
  // An event that waits longer, which only happens around a reset, is dropped,
  // because settings committed at it could then miss the end of the commit line.
  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      evt_pending_r <= 1'b0;
    end else if (commit_line || field_line) begin
      evt_pending_r <= 1'b1;
    end else if (evt_fire || pair >= COORD_W'(EVT_WAIT_PAIRS)) begin
      evt_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_vp_clk) begin
    if (commit_line || field_line) begin
      evt_data_r <= {field_line, count};
    end
  end

  assign evt_fire = evt_pending_r && !evt_busy;

  mdp_word_sync #(
      .WIDTH(EVT_W)
  ) u_evt_sync (
      .i_src_clk  (i_vp_clk),
      .i_src_rst_n(i_vp_rst_n),
      .i_src_send (evt_fire),
      .i_src_word (evt_data_r),
      .o_src_busy (evt_busy),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_dst_valid(evt_arrive),
      .o_dst_word (evt_word)
  );

  assign o_commit_evt = evt_arrive && !evt_word[CNT_W];
  assign o_field_evt = evt_arrive && evt_word[CNT_W];

  // Gather underflow pixels until the crossing is free
  assign uf_fire = (uf_acc_r != '0) && !uf_busy;
  assign uf_sum  = {1'b0, uf_fire ? UNDERFLOW_W'(0) : uf_acc_r} +
      {1'b0, line_underflow_valid ? line_underflow_pixels : UNDERFLOW_W'(0)};

  always_ff @(posedge i_vp_clk) begin
    if (!port_link_ok) begin
      uf_acc_r <= '0;
    end else begin
      uf_acc_r <= uf_sum[UNDERFLOW_W-1:0];
    end
  end

  mdp_word_sync #(
      .WIDTH(UNDERFLOW_W)
  ) u_uf_sync (
      .i_src_clk  (i_vp_clk),
      .i_src_rst_n(i_vp_rst_n),
      .i_src_send (uf_fire),
      .i_src_word (uf_acc_r),
      .o_src_busy (uf_busy),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_dst_valid(o_underflow_valid),
      .o_dst_word (o_underflow_pixels)
  );

  // Carry the line count and the running level to the core
  mdp_sync #(
      .WIDTH(CNT_W)
  ) u_count_sync (
      .i_clk  (i_clk),
      .i_rst_n(core_link_ok),
      .i_d    (count_gray),
      .o_q    (core_count_gray)
  );

  mdp_sync u_running_sync (
      .i_clk  (i_clk),
      .i_rst_n(core_link_ok),
      .i_d    (running),
      .o_q    (core_running)
  );

  assign o_port_running = core_running;

  // Buffer lines and feed the FIFO
  mdp_vp_writer u_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_ok     (core_link_ok),
      .i_port_running(core_running),
      .i_count_gray  (core_count_gray),
      .i_evt_valid   (evt_arrive),
      .i_evt_count   (evt_word[CNT_W-1:0]),
      .i_frame_start (i_frame_start),
      .i_frame_field (i_frame_field),
      .i_frame_enable(i_out_cfg.port.enable),
      .i_valid       (i_valid),
      .o_ready       (o_ready),
      .i_beat        (i_beat),
      .o_fifo_valid  (wr_valid),
      .i_fifo_ready  (wr_ready),
      .o_fifo_header (wr_header),
      .o_fifo_pix    (wr_pix),
      .o_fifo_sof    (wr_sof),
      .o_fifo_field  (wr_field),
      .o_fifo_tag    (wr_tag)
  );

  vp_send_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_fire |-> !cfg_busy);

  vp_event_not_busy :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n) evt_fire |-> !evt_busy);

  vp_events_while_running :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n)
      commit_line || field_line |-> running);

  // A line holds at most 3,840 pixels and the sum is sent after every line
  vp_underflow_fits :
  assert property (@(posedge i_vp_clk) disable iff (!port_link_ok) !uf_sum[UNDERFLOW_W]);

  vp_fifo_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_level <= FIFO_LEVEL_W'(VP_FIFO_DEPTH));

  vp_fifo_read_level :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n) rd_valid |-> rd_level != '0);

endmodule
