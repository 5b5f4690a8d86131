// Video color converter

module mdp_csc
  import mdp_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_start,
    input  logic       i_enable,
    input  logic       i_range_en,
    input  csc_cfg_t   i_csc,
    input  range_map_t i_range_map,
    input  logic       i_valid,
    output logic       o_ready,
    input  beat_t      i_beat,
    output logic       o_valid,
    input  logic       i_ready,
    output beat_t      o_beat
);

  localparam int unsigned COMPS = 3;
  localparam int unsigned RANGE_LATENCY = 2;
  localparam int unsigned MATRIX_LATENCY = 4;
  localparam int unsigned LATENCY = RANGE_LATENCY + MATRIX_LATENCY;
  localparam int unsigned OUT_DEPTH = LATENCY + 2;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SCALE_W = 5;
  localparam int unsigned FRAC_W = 3;
  localparam int unsigned EIGHTHS_W = COMP_W + FRAC_W;
  localparam int unsigned PRODUCT_W = COMP_W + SCALE_W;
  localparam int unsigned MAPPED_W = PRODUCT_W + 1;
  localparam logic signed [MAPPED_W-1:0] MID = MAPPED_W'(1 << (EIGHTHS_W - 1));
  localparam logic signed [MAPPED_W-1:0] MAPPED_MAX = MAPPED_W'(COMP_MAX << FRAC_W);

  typedef logic [PPC-1:0][COMPS-1:0][COMP_W-1:0] pixels_t;
  typedef logic [PPC-1:0][COMPS-1:0][EIGHTHS_W-1:0] eighths_t;

  typedef struct packed {
    logic [PPC-1:0][COMP_W-1:0] alpha;
    logic [PPC-1:0]             pv;
    logic                       premult;
    logic                       sol;
    logic                       eol;
    logic                       eof;
  } side_t;

  logic                          enable_r;
  logic                          luma_map_r;
  logic                          chroma_map_r;
  logic        [    SCALE_W-1:0] luma_scale_r;
  logic        [    SCALE_W-1:0] chroma_scale_r;
  csc_cfg_t                      csc_r;

  logic                          accept;
  logic                          out_pop;
  logic        [OUT_LEVEL_W-1:0] credit_used_r;
  logic        [    LATENCY-1:0] pipe_valid_r;
  side_t       [    LATENCY-1:0] pipe_side_r;

  pixels_t                       in_pix;
  logic                          map_on           [PPC][COMPS];
  logic signed [  PRODUCT_W-1:0] r1_product_r     [PPC][COMPS];
  pixels_t                       r1_pix_r;
  logic signed [   MAPPED_W-1:0] mapped           [PPC][COMPS];
  eighths_t                      r2_pix_r;
  pixels_t                       matrix_pix;

  beat_t                         out_in;
  logic                          out_rst_n;
  logic                          out_push_ready;
  logic        [OUT_LEVEL_W-1:0] out_level_unused;

  // Sample the settings of the frame
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      enable_r       <= i_enable;
      luma_map_r     <= i_enable && i_range_en && i_range_map.y_en;
      chroma_map_r   <= i_enable && i_range_en && i_range_map.uv_en;
      luma_scale_r   <= SCALE_W'(i_range_map.y_range) + SCALE_W'(9);
      chroma_scale_r <= SCALE_W'(i_range_map.uv_range) + SCALE_W'(9);
      csc_r          <= i_csc;
    end
  end

  // Accept beats against credits
  assign o_ready = i_rst_n && !i_start && (credit_used_r < OUT_LEVEL_W'(OUT_DEPTH));
  assign accept  = i_valid && o_ready;
  assign out_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      credit_used_r <= '0;
    end else if (accept && !out_pop) begin
      credit_used_r <= credit_used_r + 1'b1;
    end else if (out_pop && !accept) begin
      credit_used_r <= credit_used_r - 1'b1;
    end
  end

  // Carry alpha and flags beside the pixels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LATENCY-2:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPC; p++) begin
      pipe_side_r[0].alpha[p] <= i_beat.pix[p].a;
    end
    pipe_side_r[0].pv      <= i_beat.pv;
    pipe_side_r[0].premult <= i_beat.premult;
    pipe_side_r[0].sol     <= i_beat.sol;
    pipe_side_r[0].eol     <= i_beat.eol;
    pipe_side_r[0].eof     <= i_beat.eof;
    for (int step = 1; step < LATENCY; step++) begin
      pipe_side_r[step] <= pipe_side_r[step-1];
    end
  end

  // Scale the centred components
  // Subtracting 2048 from a 12-bit value is its top bit inverted, read as signed.
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      in_pix[p] = {i_beat.pix[p].c0, i_beat.pix[p].c1, i_beat.pix[p].c2};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        r1_product_r[p][c] <=
            PRODUCT_W'($signed({~in_pix[p][c][COMP_W-1], in_pix[p][c][COMP_W-2:0]})) *
            PRODUCT_W'($signed({1'b0, (c == 1) ? luma_scale_r : chroma_scale_r}));
      end
    end
    r1_pix_r <= in_pix;
  end

  // Re-centre and clamp, keeping eighths for the matrix
  always_comb begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        map_on[p][c] = (c == 1) ? luma_map_r : chroma_map_r;
        mapped[p][c] = MAPPED_W'(r1_product_r[p][c]) + MID;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPC; p++) begin
      for (int c = 0; c < COMPS; c++) begin
        if (!map_on[p][c]) begin
          r2_pix_r[p][c] <= {r1_pix_r[p][c], FRAC_W'(0)};
        end else if (mapped[p][c] < 0) begin
          r2_pix_r[p][c] <= '0;
        end else if (mapped[p][c] > MAPPED_MAX) begin
          r2_pix_r[p][c] <= EIGHTHS_W'(MAPPED_MAX);
        end else begin
          r2_pix_r[p][c] <= mapped[p][c][EIGHTHS_W-1:0];
        end
      end
    end
  end

  // Apply the matrix
  mdp_post_matrix #(
      .IN_FRAC_W(FRAC_W)
  ) u_matrix (
      .i_clk   (i_clk),
      .i_enable(enable_r),
      .i_csc   (csc_r),
      .i_pix   (r2_pix_r),
      .o_pix   (matrix_pix)
  );

  // Rebuild the beat and clear padding
  always_comb begin
    out_in.pv      = pipe_side_r[LATENCY-1].pv;
    out_in.premult = pipe_side_r[LATENCY-1].premult;
    out_in.sol     = pipe_side_r[LATENCY-1].sol;
    out_in.eol     = pipe_side_r[LATENCY-1].eol;
    out_in.eof     = pipe_side_r[LATENCY-1].eof;
    for (int p = 0; p < PPC; p++) begin
      out_in.pix[p] = '{
          a: pipe_side_r[LATENCY-1].alpha[p],
          c0: matrix_pix[p][2],
          c1: matrix_pix[p][1],
          c2: matrix_pix[p][0]
      };
      if (!out_in.pv[p]) begin
        out_in.pix[p] = '0;
      end
    end
  end

  // Hold results until taken
  assign out_rst_n = i_rst_n && !i_start;

  mdp_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(out_rst_n),
      .i_valid(pipe_valid_r[LATENCY-1]),
      .o_ready(out_push_ready),
      .i_data (out_in),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat),
      .o_level(out_level_unused)
  );

  // Assertions
  csc_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_used_r <= OUT_LEVEL_W'(OUT_DEPTH));

  csc_push_fits :
  assert property (@(posedge i_clk) disable iff (!out_rst_n)
      pipe_valid_r[LATENCY-1] |-> out_push_ready);

  csc_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ));

  csc_nothing_in_start_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_ready && !o_valid);

endmodule
