// Staging queue: every beat written once, in plane order

module formal_pbuf_stage
  import mdp_pkg::*;
#(
    parameter  int unsigned DEPTH         = 4,
    localparam int unsigned PLANE_W       = $clog2(NUM_PLANES),
    localparam int unsigned STAGE_COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_push,
    input logic [     PLANE_W-1:0] i_plane,
    input logic [PBUF_WORD_AW-1:0] i_addr,
    input logic                    i_publish,
    input logic [             2:0] i_burst,
    input logic [  NUM_PLANES-1:0] i_flush,
    input logic                    i_take,
    input logic                    i_tag
);

  localparam int unsigned COUNT_W = STAGE_COUNT_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [STAGE_COUNT_W-1:0] o_count;
  logic [STAGE_COUNT_W-1:0] o_count_next;
  logic                     o_head_valid;
  logic                     o_head_live;
  logic [      PLANE_W-1:0] o_head_plane;
  logic [ PBUF_WORD_AW-1:0] o_head_addr;
  logic [   AXI_DATA_W-1:0] o_head_data;
  logic                     o_head_publish;
  logic [              2:0] o_head_burst;
  logic                     o_pair_valid;
  logic                     o_pair_live;
  logic [      PLANE_W-1:0] o_pair_plane;
  logic [ PBUF_WORD_AW-1:0] o_pair_addr;
  logic [   AXI_DATA_W-1:0] o_pair_data;
  logic                     o_pair_publish;
  logic [              2:0] o_pair_burst;

  logic                     started_r = 1'b0;
  logic [   AXI_DATA_W-1:0] data;
  logic                     tag_push;
  logic [      COUNT_W-1:0] count_r;
  logic [      COUNT_W-1:0] removed;
  logic                     head_tagged;
  logic                     pair_tagged;
  logic                     head_same;
  logic                     pair_same;
  logic                     tracking_r;
  logic                     taken_r;
  logic                     flushed_r;
  logic [      PLANE_W-1:0] tag_plane_r;
  logic [ PBUF_WORD_AW-1:0] tag_addr_r;
  logic                     tag_publish_r;
  logic [              2:0] tag_burst_r;
  logic [      COUNT_W-1:0] ahead_r;
  logic [      COUNT_W-1:0] takes_r;

  // The tagged beat carries a one in bit 0 and every other beat a zero. The
  // queue moves every data bit alike, so the other bits are left out.
  assign tag_push = i_push && i_tag && !tracking_r && !taken_r;
  assign data = AXI_DATA_W'(tag_push);

  mdp_pbuf_stage u_stage (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (i_push),
      .i_plane       (i_plane),
      .i_addr        (i_addr),
      .i_data        (data),
      .i_publish     (i_publish),
      .i_burst       (i_burst),
      .i_flush       (i_flush),
      .i_take        (i_take),
      .o_count       (o_count),
      .o_count_next  (o_count_next),
      .o_head_valid  (o_head_valid),
      .o_head_live   (o_head_live),
      .o_head_plane  (o_head_plane),
      .o_head_addr   (o_head_addr),
      .o_head_data   (o_head_data),
      .o_head_publish(o_head_publish),
      .o_head_burst  (o_head_burst),
      .o_pair_valid  (o_pair_valid),
      .o_pair_live   (o_pair_live),
      .o_pair_plane  (o_pair_plane),
      .o_pair_addr   (o_pair_addr),
      .o_pair_data   (o_pair_data),
      .o_pair_publish(o_pair_publish),
      .o_pair_burst  (o_pair_burst)
  );

  // Start in reset, take only a staged beat and push only into room
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_take || o_head_valid);
      assume (32'(count_r) - 32'(removed) + 32'(i_push) <= DEPTH);
      assume (32'(i_plane) < NUM_PLANES && !(i_push && i_flush[i_plane]));
    end
  end

  // Count staged beats
  assign removed = i_take ? (o_pair_valid ? COUNT_W'(2) : COUNT_W'(1)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r - removed + COUNT_W'(i_push);
    end
  end

  // Follow the tagged beat and the beats of its plane staged before it
  assign head_tagged = i_take && o_head_data[0];
  assign pair_tagged = i_take && o_pair_valid && o_pair_data[0];
  assign head_same   = i_take && !o_head_data[0] && o_head_plane == tag_plane_r;
  assign pair_same   = i_take && o_pair_valid && !o_pair_data[0] && o_pair_plane == tag_plane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      taken_r    <= 1'b0;
    end else if (tag_push) begin
      tracking_r <= 1'b1;
      flushed_r <= 1'b0;
      tag_plane_r <= i_plane;
      tag_addr_r <= i_addr;
      tag_publish_r <= i_publish;
      tag_burst_r <= i_burst;
      takes_r <= '0;
      ahead_r <= same_plane_staged(
          i_plane
      ) - COUNT_W'(head_same_as(
          i_plane
      )) - COUNT_W'(pair_same_as(
          i_plane
      ));
    end else if (tracking_r) begin
      if (head_tagged || pair_tagged) begin
        tracking_r <= 1'b0;
        taken_r    <= 1'b1;
      end
      if (i_flush[tag_plane_r]) begin
        flushed_r <= 1'b1;
      end
      if (i_take) begin
        takes_r <= takes_r + 1'b1;
      end
      ahead_r <= ahead_r - COUNT_W'(head_same) - COUNT_W'(pair_same);
    end
  end

  // Beats of a plane staged now, counted by the reference
  logic [COUNT_W-1:0] plane_count_r[NUM_PLANES];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (!i_rst_n) begin
        plane_count_r[p] <= '0;
      end else begin
        plane_count_r[p] <= plane_count_r[p] + COUNT_W'(i_push && 32'(i_plane) == p) -
            COUNT_W'(i_take && 32'(o_head_plane) == p) -
            COUNT_W'(i_take && o_pair_valid && 32'(o_pair_plane) == p);
      end
    end
  end

  function automatic logic [COUNT_W-1:0] same_plane_staged(input logic [PLANE_W-1:0] plane);
    return plane_count_r[plane];
  endfunction

  function automatic logic head_same_as(input logic [PLANE_W-1:0] plane);
    return i_take && o_head_plane == plane;
  endfunction

  function automatic logic pair_same_as(input logic [PLANE_W-1:0] plane);
    return i_take && o_pair_valid && o_pair_plane == plane;
  endfunction

  // The count and the head follow the queue
  count_exact :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (o_count == count_r && o_head_valid == (count_r != '0) && count_r <= FULL));

  // The tagged beat leaves once, with its fields, marked dead if flushed
  tagged_taken_once :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !(head_tagged || pair_tagged) ||
      (tracking_r && !(head_tagged && pair_tagged)));

  tagged_fields :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !(tracking_r && head_tagged) ||
      (o_head_plane == tag_plane_r && o_head_addr == tag_addr_r &&
       o_head_publish == tag_publish_r && o_head_burst == tag_burst_r &&
       o_head_live == !flushed_r));

  tagged_pair_fields :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !(tracking_r && pair_tagged) ||
      (o_pair_plane == tag_plane_r && o_pair_addr == tag_addr_r &&
       o_pair_publish == tag_publish_r && o_pair_burst == tag_burst_r &&
       o_pair_live == !flushed_r));

  // Beats of one plane leave in order, a head and its pair together
  tagged_in_plane_order :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !tracking_r ||
      ((!head_tagged || ahead_r == '0) && (!pair_tagged || ahead_r == COUNT_W'(head_same)) &&
       (head_tagged || pair_tagged || ahead_r >= COUNT_W'(head_same) + COUNT_W'(pair_same))));

  // Staged beats never pass the tagged one more than the depth allows
  tagged_in_time :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !tracking_r || 32'(takes_r) < DEPTH);

endmodule
