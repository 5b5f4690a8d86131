// Output monitor

module mdp_mon
  import mdp_pkg::*;
(
    // Core side
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_crc_valid,
    output logic      [  CRC_W-1:0] o_crc_result,
    output logic                    o_crc_mismatch,
    output logic                    o_frozen,
    // Port side, aligned with the port pins
    input  logic                    i_vp_clk,
    input  logic                    i_vp_rst_n,
    input  port_cfg_t               i_port_cfg,
    input  logic                    i_frame_pulse,
    input  logic                    i_active,
    input  logic      [COORD_W-1:0] i_line,
    input  logic      [COORD_W-1:0] i_pair,
    input  logic                    i_field,
    input  port_pix_t [    PPC-1:0] i_data
);

  localparam int unsigned X_W = COORD_W + 1;
  localparam int unsigned PARITIES = 2;

  // Settings of one frame or field
  typedef struct packed {
    logic                crc_en;
    logic                check_en;
    logic                freeze_en;
    logic [FREEZE_W-1:0] freeze_frames;
    logic [COORD_W-1:0]  x0;
    logic [COORD_W-1:0]  x1;
    logic [COORD_W-1:0]  y0;
    logic [COORD_W-1:0]  y1;
    logic [COORD_W-1:0]  last_line;
    logic [COORD_W-1:0]  last_pair;
    logic [CRC_W-1:0]    expect_crc;
    logic                parity;
  } frame_cfg_t;

  // Settings a result is checked with
  typedef struct packed {
    logic                check_en;
    logic                freeze_en;
    logic [FREEZE_W-1:0] freeze_frames;
    logic [CRC_W-1:0]    expect_crc;
    logic                parity;
  } check_cfg_t;

  // Settings of the freeze check
  typedef struct packed {
    logic                freeze_en;
    logic [FREEZE_W-1:0] freeze_frames;
    logic                parity;
  } freeze_cfg_t;

  // Result sent to the core
  typedef struct packed {
    logic [CRC_W-1:0] crc;
    logic             mismatch;
    logic             frozen;
  } report_t;

  frame_cfg_t                            frame_r;
  logic                                  pulse_r;
  logic                                  active_r;
  logic                                  running_r;
  logic        [ COORD_W-1:0]            line_r;
  logic        [ COORD_W-1:0]            pair_r;
  port_pix_t   [     PPC-1:0]            data_r;

  logic                                  open_r;
  logic                                  frame_ok;
  logic        [     X_W-1:0]            x_left;
  logic        [     X_W-1:0]            x_right;
  logic                                  line_in;
  logic        [     PPC-1:0]            column_in;
  logic        [     PPC-1:0]            take;
  logic                                  last;
  logic                                  cut;
  logic                                  skip;
  logic                                  start_r;
  logic        [     PPC-1:0]            take_r;
  port_pix_t   [     PPC-1:0]            pix_r;
  logic                                  last_r;
  check_cfg_t                            end_cfg_r;
  logic                                  crc_done;
  logic        [   CRC_W-1:0]            crc;

  logic                                  judge_r;
  freeze_cfg_t                           judge_cfg_r;
  logic        [   CRC_W-1:0]            result_r;
  logic                                  mismatch_r;
  logic                                  repeated_r;
  logic        [PARITIES-1:0]            prev_valid_r;
  logic        [PARITIES-1:0][CRC_W-1:0] prev_r;
  logic        [FREEZE_W-1:0]            run_r;
  logic        [FREEZE_W-1:0]            run_nxt;
  logic                                  raised_r;
  logic                                  frozen;

  logic                                  send;
  logic                                  send_busy;
  report_t                               result;
  logic                                  valid;
  report_t                               report;
  logic                                  unused_cfg;

  assign unused_cfg = ^{i_port_cfg.hsync_pol, i_port_cfg.vsync_pol, i_port_cfg.de_pol,
                        i_port_cfg.htotal, i_port_cfg.hsync_start, i_port_cfg.hsync_end,
                        i_port_cfg.vtotal0, i_port_cfg.vtotal1, i_port_cfg.vsync_start,
                        i_port_cfg.vsync_end, i_port_cfg.commit_line, i_port_cfg.underflow_color};

  // Take the frame's settings at its first pair
  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      frame_r <= '0;
    end else if (i_frame_pulse) begin
      frame_r.crc_en        <= i_port_cfg.crc_en;
      frame_r.check_en      <= i_port_cfg.crc_check_en;
      frame_r.freeze_en     <= i_port_cfg.freeze_en;
      frame_r.freeze_frames <= i_port_cfg.freeze_frames;
      frame_r.x0            <= i_port_cfg.crc_x0;
      frame_r.x1            <= i_port_cfg.crc_x1;
      frame_r.y0            <= i_port_cfg.crc_y0;
      frame_r.y1            <= i_port_cfg.crc_y1;
      frame_r.last_line     <= i_port_cfg.vact - COORD_W'(1);
      frame_r.last_pair     <= (i_port_cfg.hact >> 1) - COORD_W'(1);
      frame_r.expect_crc    <= i_port_cfg.crc_expect;
      frame_r.parity        <= i_port_cfg.interlaced && i_field;
    end
  end

  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      pulse_r   <= 1'b0;
      active_r  <= 1'b0;
      running_r <= 1'b0;
      line_r    <= '0;
      pair_r    <= '0;
    end else begin
      pulse_r   <= i_frame_pulse;
      active_r  <= i_active;
      running_r <= i_port_cfg.enable;
      line_r    <= i_line;
      pair_r    <= i_pair;
    end
    data_r <= i_data;
  end

  // Track the open frame: its first pair opens it, its last pair or an idle port closes it
  assign last = active_r && (line_r == frame_r.last_line) && (pair_r == frame_r.last_pair);
  assign frame_ok = running_r && (pulse_r || open_r);
  assign cut = open_r && (pulse_r || !running_r);
  assign skip = pulse_r && !frame_r.crc_en;

  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= frame_ok && !last;
    end
  end

  // Mark the pixels of the pair inside the region
  assign x_left = {pair_r, 1'b0};
  assign x_right = {pair_r, 1'b1};
  assign line_in = (line_r >= frame_r.y0) && (line_r < frame_r.y1);

  assign column_in[0] = (x_left >= X_W'(frame_r.x0)) && (x_left < X_W'(frame_r.x1));
  assign column_in[1] = (x_right >= X_W'(frame_r.x0)) && (x_right < X_W'(frame_r.x1));
  assign take = (active_r && frame_ok && frame_r.crc_en && line_in) ? column_in : '0;

  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      start_r <= 1'b0;
      take_r  <= '0;
      last_r  <= 1'b0;
    end else begin
      start_r <= pulse_r && running_r;
      take_r  <= take;
      last_r  <= last && frame_ok && frame_r.crc_en;
    end
    pix_r <= data_r;
    if (last) begin
      end_cfg_r.check_en      <= frame_r.check_en;
      end_cfg_r.freeze_en     <= frame_r.freeze_en;
      end_cfg_r.freeze_frames <= frame_r.freeze_frames;
      end_cfg_r.expect_crc    <= frame_r.expect_crc;
      end_cfg_r.parity        <= frame_r.parity;
    end
  end

  mdp_mon_crc u_crc (
      .i_clk  (i_vp_clk),
      .i_rst_n(i_vp_rst_n),
      .i_start(start_r),
      .i_take (take_r),
      .i_data (pix_r),
      .i_last (last_r),
      .o_done (crc_done),
      .o_crc  (crc)
  );

  // Compare with the expected value and the previous result of the same parity
  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n) begin
      judge_r <= 1'b0;
    end else begin
      judge_r <= crc_done;
    end
    if (crc_done) begin
      judge_cfg_r <= '{
          freeze_en: end_cfg_r.freeze_en,
          freeze_frames: end_cfg_r.freeze_frames,
          parity: end_cfg_r.parity
      };
      result_r <= crc;
      mismatch_r <= end_cfg_r.check_en && (crc != end_cfg_r.expect_crc);
      repeated_r <= prev_valid_r[end_cfg_r.parity] && (crc == prev_r[end_cfg_r.parity]);
    end
  end

  // Count the run of repeated results and raise frozen once per run
  assign run_nxt = !repeated_r ? '0 : ((run_r == '1) ? run_r : run_r + FREEZE_W'(1));
  assign frozen = judge_cfg_r.freeze_en && (judge_cfg_r.freeze_frames != '0) &&
      (run_nxt >= judge_cfg_r.freeze_frames) && !(repeated_r && raised_r);

  // A frame without a result breaks the run
  always_ff @(posedge i_vp_clk) begin
    if (!i_vp_rst_n || cut || skip) begin
      prev_valid_r <= '0;
      run_r        <= '0;
      raised_r     <= 1'b0;
    end else if (judge_r) begin
      prev_valid_r[judge_cfg_r.parity] <= 1'b1;
      run_r                            <= run_nxt;
      raised_r                         <= (repeated_r && raised_r) || frozen;
    end
  end

  always_ff @(posedge i_vp_clk) begin
    if (judge_r) begin
      prev_r[judge_cfg_r.parity] <= result_r;
    end
  end

  // Hand the result to the core; a crossing held in reset drops it
  assign send   = judge_r && !send_busy;

  assign result = '{crc: result_r, mismatch: mismatch_r, frozen: frozen};

  mdp_word_sync #(
      .WIDTH($bits(report_t))
  ) u_result_sync (
      .i_src_clk  (i_vp_clk),
      .i_src_rst_n(i_vp_rst_n),
      .i_src_send (send),
      .i_src_word (result),
      .o_src_busy (send_busy),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_dst_valid(valid),
      .o_dst_word (report)
  );

  assign o_crc_valid    = valid;
  assign o_crc_result   = report.crc;
  assign o_crc_mismatch = valid && report.mismatch;
  assign o_frozen       = valid && report.frozen;

  mon_take_in_frame :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n) take != '0 |-> active_r && frame_ok);

  mon_last_active :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n) last_r |=> !last_r);

  // The blanking after the last active line keeps a result ahead of the next frame
  mon_result_before_frame :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n)
      (last_r || crc_done || judge_r) |-> !pulse_r);

  mon_no_break_while_judging :
  assert property (@(posedge i_vp_clk) disable iff (!i_vp_rst_n) judge_r |-> !cut && !skip);

  mon_report_with_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_crc_mismatch || o_frozen) |-> o_crc_valid);

endmodule
