// Port writer read invariants

module formal_vp_writer
  import mdp_pkg::*;
#(
    parameter bit LINES = 1'b0
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_link_ok,
    input logic                             i_port_running,
    input logic       [VP_LINE_COUNT_W-1:0] i_count_gray,
    input logic                             i_evt_valid,
    input logic       [VP_LINE_COUNT_W-1:0] i_evt_count,
    input logic                             i_frame_start,
    input logic                             i_frame_field,
    input logic                             i_frame_enable,
    input logic                             i_valid,
    input port_beat_t                       i_beat,
    input logic                             i_fifo_ready,
    // Read state, tied to the writer's own by the proof script
    input logic                             i_rd_full,
    input logic                             i_rd_done,
    input logic                             i_rd_issue,
    input logic                             i_data_push,
    input logic       [    LINE_PAIR_W-1:0] i_rd_addr,
    input logic       [    LINE_PAIR_W-1:0] i_rd_len,
    input logic                             i_rd_dvalid,
    input logic                             i_rd_hdr,
    // Write state, tied to the writer's own by the line proof's script
    input logic                             i_frame,
    input logic                             i_store,
    input logic       [    LINE_PAIR_W-1:0] i_wr_addr
);

  logic                            o_ready;
  logic                            o_fifo_valid;
  logic                            o_fifo_header;
  port_pix_t [            PPC-1:0] o_fifo_pix;
  logic                            o_fifo_sof;
  logic                            o_fifo_field;
  logic      [VP_LINE_COUNT_W-1:0] o_fifo_tag;
  logic                            started_r = 1'b0;
  logic                            flush;
  logic                            accept;
  logic      [    LINE_PAIR_W:0]   line_beats_r;
  logic                            frame_enable_r;

  mdp_vp_writer u_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_ok     (i_link_ok),
      .i_port_running(i_port_running),
      .i_count_gray  (i_count_gray),
      .i_evt_valid   (i_evt_valid),
      .i_evt_count   (i_evt_count),
      .i_frame_start (i_frame_start),
      .i_frame_field (i_frame_field),
      .i_frame_enable(i_frame_enable),
      .i_valid       (i_valid),
      .o_ready       (o_ready),
      .i_beat        (i_beat),
      .o_fifo_valid  (o_fifo_valid),
      .i_fifo_ready  (i_fifo_ready),
      .o_fifo_header (o_fifo_header),
      .o_fifo_pix    (o_fifo_pix),
      .o_fifo_sof    (o_fifo_sof),
      .o_fifo_field  (o_fifo_field),
      .o_fifo_tag    (o_fifo_tag)
  );

  // Start in reset
  // The line RAMs are replaced by a model with free read data, since the read
  // state does not depend on the data.
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Check the read state at every edge out of reset
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && !LINES) begin
      read_idle : assert (i_rd_full || (i_rd_addr == '0 && !i_rd_dvalid && !i_rd_hdr));
      read_in_line : assert (!i_rd_full || i_rd_addr <= i_rd_len);
      push_reads_or_ends : assert (!i_data_push || i_rd_issue || i_rd_done);
    end
  end

  // Count the beats taken since the last line end or frame start
  assign flush  = i_frame_start || !i_port_running;
  assign accept = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || (accept && i_beat.eol)) begin
      line_beats_r <= '0;
    end else if (accept) begin
      line_beats_r <= line_beats_r + 1'b1;
    end
  end

  // Keep the enable of the frame being sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_enable_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_enable_r <= i_frame_enable;
    end
  end

  // Send lines of at most MAX_LINE_PAIRS beats in frames of enabled settings
  // Lines of a disabled frame have any length.
  always_comb begin
    if (LINES && accept && !i_beat.eol && frame_enable_r) begin
      assume (32'(line_beats_r) < MAX_LINE_PAIRS - 1);
    end
  end

  // Never store a beat other than the last at the line store's last word
  // That beat would take the branch that holds the write address.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && LINES) begin
      idle_address : assert (i_frame || i_wr_addr == '0);
      frame_enabled : assert (!i_frame || frame_enable_r);
      address_behind : assert (32'(i_wr_addr) <= 32'(line_beats_r));
      line_fits : assert (flush || !(accept && i_frame && !i_beat.eol && i_store &&
                                     32'(i_wr_addr) == MAX_LINE_PAIRS - 1));
    end
  end

endmodule
