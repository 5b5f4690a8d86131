// Output post-processing

module mdp_post
  import mdp_pkg::*;
#(
    // Names the output only, both outputs share one datapath
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned OUTPUT_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Only the matrix, gamma and dither fields of the output bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_cfg_t   i_out_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_frame_start,
    input  gamma_wr_t  i_gamma_wr,
    input  logic       i_valid,
    output logic       o_ready,
    // Alpha, pixel valid and premultiplied flags are not used after blending
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t      i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_valid,
    input  logic       i_ready,
    output port_beat_t o_beat
);

  localparam int unsigned COMPS = 3;
  localparam int unsigned MATRIX_LATENCY = 4;
  localparam int unsigned LATENCY = 1 + MATRIX_LATENCY + 3;
  localparam int unsigned READ_OFFSET = 1 + MATRIX_LATENCY;
  localparam int unsigned DITHER_STAGE = LATENCY - 2;
  localparam int unsigned OUT_DEPTH = 12;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SUM_W = COMP_W + 1;

  typedef logic [PPC-1:0][COMPS-1:0][COMP_W-1:0] pixels_t;

  // Dither thresholds at {line, column} modulo 4, last entry first
  localparam logic [15:0][3:0] BAYER = {
    4'd5,
    4'd13,
    4'd7,
    4'd15,
    4'd9,
    4'd1,
    4'd11,
    4'd3,
    4'd6,
    4'd14,
    4'd4,
    4'd12,
    4'd10,
    4'd2,
    4'd8,
    4'd0
  };

  logic                                                  matrix_en_r;
  logic                                                  gamma_en_r;
  dither_e                                               dither_r;
  csc_cfg_t                                              csc_r;

  logic                                                  write_slot;
  logic                                                  credit;
  logic                                                  accept;
  logic                                                  out_pop;
  logic       [OUT_LEVEL_W-1:0]                          credit_used_r;
  logic                                                  pair_odd_r;
  logic       [            1:0]                          line_r;
  logic                                                  pair_odd;

  pixels_t                                               in_pix_r;
  logic       [    LATENCY-1:0]                          pipe_valid_r;
  logic       [    LATENCY-1:0]                          pipe_sol_r;
  logic       [    LATENCY-1:0]                          pipe_eol_r;
  logic       [    LATENCY-1:0]                          pipe_eof_r;
  logic       [    LATENCY-1:0]                          pipe_pair_odd_r;
  logic       [    LATENCY-1:0][      1:0]               pipe_line_r;

  pixels_t                                               matrix_pix;
  pixels_t                                               lookup_pix_r;
  logic       [        PPC-1:0][COMPS-1:0][GAMMA_AW-1:0] gamma_index;
  logic       [        PPC-1:0][COMPS-1:0][ GAMMA_W-1:0] gamma_entry;
  pixels_t                                               gamma_pix_r;
  port_beat_t                                            dither_beat;
  port_beat_t                                            out_beat_r;

  logic                                                  out_rst_n;
  logic                                                  out_push_ready;
  logic       [OUT_LEVEL_W-1:0]                          out_level_unused;

  // Quantize one component to the port
  function automatic logic [PORT_COMP_W-1:0] quantize(
      input logic [COMP_W-1:0] value, input dither_e depth, input logic [3:0] threshold);
    logic [SUM_W-1:0] sum;
    case (depth)
      DITHER_6: begin
        sum = SUM_W'(value) + SUM_W'({threshold, 2'b00});
        return sum[COMP_W] ? {6'h3f, 4'h0} : {sum[COMP_W-1:6], 4'h0};
      end
      DITHER_8: begin
        sum = SUM_W'(value) + SUM_W'(threshold);
        return sum[COMP_W] ? {8'hff, 2'h0} : {sum[COMP_W-1:4], 2'h0};
      end
      DITHER_10: begin
        sum = SUM_W'(value) + SUM_W'(threshold[3:2]);
        return sum[COMP_W] ? 10'h3ff : sum[COMP_W-1:2];
      end
      default: return value[COMP_W-1:2];
    endcase
  endfunction

  // Hold the bank for the frame
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      matrix_en_r <= i_out_cfg.csc_en;
      gamma_en_r  <= i_out_cfg.gamma_en;
      dither_r    <= i_out_cfg.dither;
      csc_r       <= i_out_cfg.csc;
    end
  end

  // Accept beats against credits
  // Credits cover every beat between the input and the output queue, so the
  // pipeline never stalls. A table write takes the input slot of its cycle.
  assign credit  = (credit_used_r < OUT_LEVEL_W'(OUT_DEPTH));
  assign o_ready = i_rst_n && credit && !write_slot && !i_frame_start;
  assign accept  = i_valid && o_ready;
  assign out_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      credit_used_r <= '0;
    end else if (accept && !out_pop) begin
      credit_used_r <= credit_used_r + 1'b1;
    end else if (out_pop && !accept) begin
      credit_used_r <= credit_used_r - 1'b1;
    end
  end

  // Track the screen position
  assign pair_odd = pair_odd_r && !i_beat.sol;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      pair_odd_r <= 1'b0;
      line_r     <= '0;
    end else if (accept) begin
      pair_odd_r <= !pair_odd && !i_beat.eol;
      if (i_beat.eol) begin
        line_r <= line_r + 1'b1;
      end
    end
  end

  // Take the color of the beat
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPC; p++) begin
      in_pix_r[p] <= {i_beat.pix[p].c0, i_beat.pix[p].c1, i_beat.pix[p].c2};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LATENCY-2:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_sol_r      <= {pipe_sol_r[LATENCY-2:0], i_beat.sol};
    pipe_eol_r      <= {pipe_eol_r[LATENCY-2:0], i_beat.eol};
    pipe_eof_r      <= {pipe_eof_r[LATENCY-2:0], i_beat.eof};
    pipe_pair_odd_r <= {pipe_pair_odd_r[LATENCY-2:0], pair_odd};
    pipe_line_r     <= {pipe_line_r[LATENCY-2:0], line_r};
  end

  // Apply the matrix
  mdp_post_matrix u_matrix (
      .i_clk   (i_clk),
      .i_enable(matrix_en_r),
      .i_csc   (csc_r),
      .i_pix   (in_pix_r),
      .o_pix   (matrix_pix)
  );

  // Look up the gamma tables
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        gamma_index[p][c] = matrix_pix[p][c][COMP_W-1:COMP_W-GAMMA_AW];
      end
    end
  end

  mdp_post_gamma #(
      .READ_OFFSET(READ_OFFSET)
  ) u_gamma (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gamma_wr  (i_gamma_wr),
      .o_write_slot(write_slot),
      .i_read      (pipe_valid_r[MATRIX_LATENCY] && gamma_en_r),
      .i_index     (gamma_index),
      .o_entry     (gamma_entry)
  );

  always_ff @(posedge i_clk) begin
    lookup_pix_r <= matrix_pix;
  end

  always_ff @(posedge i_clk) begin
    gamma_pix_r <= gamma_en_r ? pixels_t'(gamma_entry) : lookup_pix_r;
  end

  // Dither to the port width
  always_comb begin
    logic [1:0] line;
    line        = pipe_line_r[DITHER_STAGE];
    dither_beat = '0;
    for (int p = 0; p < PPC; p++) begin
      logic [3:0] threshold;
      threshold = BAYER[{line, pipe_pair_odd_r[DITHER_STAGE], 1'(p)}];
      dither_beat.pix[p] = {
        quantize(gamma_pix_r[p][2], dither_r, threshold),
        quantize(gamma_pix_r[p][1], dither_r, threshold),
        quantize(gamma_pix_r[p][0], dither_r, threshold)
      };
    end
    dither_beat.sol = pipe_sol_r[DITHER_STAGE];
    dither_beat.eol = pipe_eol_r[DITHER_STAGE];
    dither_beat.eof = pipe_eof_r[DITHER_STAGE];
  end

  always_ff @(posedge i_clk) begin
    out_beat_r <= dither_beat;
  end

  // Queue the port beats
  assign out_rst_n = i_rst_n && !i_frame_start;

  mdp_fifo #(
      .WIDTH(PORT_BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(out_rst_n),
      .i_valid(pipe_valid_r[LATENCY-1]),
      .o_ready(out_push_ready),
      .i_data (out_beat_r),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat),
      .o_level(out_level_unused)
  );

  // Assertions
  post_queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start)
      pipe_valid_r[LATENCY-1] |-> out_push_ready);

  post_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_used_r <= OUT_LEVEL_W'(OUT_DEPTH));

  post_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> i_frame_start || (o_valid && $stable(
      o_beat
  )));

  post_in_no_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_slot |-> !o_ready);

`ifndef SYNTHESIS
  // Track whether the next accepted beat opens the frame
  logic expect_sol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      expect_sol_r <= 1'b1;
    end else if (accept) begin
      expect_sol_r <= 1'b0;
    end
  end

  post_first_beat_sol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && expect_sol_r |-> i_beat.sol);
`endif

endmodule
