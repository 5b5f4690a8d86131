// Write staging queue with column pairing

module mdp_pbuf_stage
  import mdp_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned ADDR_W = PBUF_WORD_AW,
    localparam int unsigned PLANE_W = $clog2(NUM_PLANES),
    localparam int unsigned STAGE_COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_push,
    input  logic [      PLANE_W-1:0] i_plane,
    input  logic [       ADDR_W-1:0] i_addr,
    input  logic [   AXI_DATA_W-1:0] i_data,
    input  logic                     i_publish,
    input  logic [              2:0] i_burst,
    input  logic [   NUM_PLANES-1:0] i_flush,
    input  logic                     i_take,
    output logic [STAGE_COUNT_W-1:0] o_count,
    output logic [STAGE_COUNT_W-1:0] o_count_next,

    // Oldest beat and its partner in the other column
    output logic                  o_head_valid,
    output logic                  o_head_live,
    output logic [   PLANE_W-1:0] o_head_plane,
    output logic [    ADDR_W-1:0] o_head_addr,
    output logic [AXI_DATA_W-1:0] o_head_data,
    output logic                  o_head_publish,
    output logic [           2:0] o_head_burst,
    output logic                  o_pair_valid,
    output logic                  o_pair_live,
    output logic [   PLANE_W-1:0] o_pair_plane,
    output logic [    ADDR_W-1:0] o_pair_addr,
    output logic [AXI_DATA_W-1:0] o_pair_data,
    output logic                  o_pair_publish,
    output logic [           2:0] o_pair_burst
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [ADDR_W-1:0]  addr;
    logic               publish;
    logic [2:0]         burst;
    logic               dead;
  } meta_t;

  meta_t [        DEPTH-1:0]                 meta_r;
  logic  [        DEPTH-1:0][AXI_DATA_W-1:0] data_r;
  logic  [STAGE_COUNT_W-1:0]                 count_r;
  logic  [        DEPTH-1:0]                 first_of_plane;
  logic                                      pair_found;
  logic  [      INDEX_W-1:0]                 pair_index;
  logic  [STAGE_COUNT_W-1:0]                 removed;
  logic  [STAGE_COUNT_W-1:0]                 kept;
  meta_t                                     push_meta;
  logic  [        DEPTH-1:0][     INDEX_W:0] source;

  // Find the partner: the first later beat in the other column that is the
  // oldest staged beat of its plane, so each plane is written in order
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      first_of_plane[i] = 1'b1;
      for (int k = 1; k < DEPTH; k++) begin
        if (k < i && meta_r[k].plane == meta_r[i].plane) begin
          first_of_plane[i] = 1'b0;
        end
      end
    end
    pair_found = 1'b0;
    pair_index = '0;
    for (int i = DEPTH - 1; i >= 1; i--) begin
      if ((STAGE_COUNT_W'(i) < count_r) && first_of_plane[i] &&
          (meta_r[i].addr[0] != meta_r[0].addr[0])) begin
        pair_found = 1'b1;
        pair_index = INDEX_W'(i);
      end
    end
  end

  assign o_head_valid = count_r != '0;
  assign o_head_live = !meta_r[0].dead;
  assign o_head_plane = meta_r[0].plane;
  assign o_head_addr = meta_r[0].addr;
  assign o_head_data = data_r[0];
  assign o_head_publish = meta_r[0].publish;
  assign o_head_burst = meta_r[0].burst;
  assign o_pair_valid = pair_found;
  assign o_pair_live = !meta_r[pair_index].dead;
  assign o_pair_plane = meta_r[pair_index].plane;
  assign o_pair_addr = meta_r[pair_index].addr;
  assign o_pair_data = data_r[pair_index];
  assign o_pair_publish = meta_r[pair_index].publish;
  assign o_pair_burst = meta_r[pair_index].burst;

  // Count what leaves and what stays
  assign removed = i_take ? (pair_found ? STAGE_COUNT_W'(2) : STAGE_COUNT_W'(1)) : '0;
  assign kept = count_r - removed;
  assign o_count = count_r;
  assign o_count_next = kept + STAGE_COUNT_W'(i_push);
  assign push_meta = '{
          plane: i_plane,
          addr: i_addr,
          publish: i_publish,
          burst: i_burst,
          dead: 1'b0
      };

  // Collapse over the removed entries
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      source[i] = (INDEX_W + 1)'(i);
      if (i_take) begin
        source[i] = (pair_found && ((INDEX_W + 1)'(i + 1) >= {1'b0, pair_index})) ?
            (INDEX_W + 1)'(i + 2) : (INDEX_W + 1)'(i + 1);
      end
    end
  end

  // Append the push and mark beats of flushed planes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= o_count_next;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (STAGE_COUNT_W'(i) == kept) begin
        if (i_push) begin
          meta_r[i] <= push_meta;
          data_r[i] <= i_data;
        end
      end else if (32'(source[i]) < DEPTH) begin
        meta_r[i] <= meta_r[INDEX_W'(source[i])];
        data_r[i] <= data_r[INDEX_W'(source[i])];
        if (flushed(meta_r[INDEX_W'(source[i])].plane)) begin
          meta_r[i].dead <= 1'b1;
        end
      end
    end
  end

  function automatic logic flushed(input logic [PLANE_W-1:0] plane);
    return (32'(plane) < NUM_PLANES) && i_flush[plane];
  endfunction

  queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count_next) <= DEPTH);

  take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_head_valid);

`ifndef SYNTHESIS
  // Follow one beat at a time, known by its plane, address and data
  // A beat is followed only while no older beat of its plane is staged and
  // its plane is not flushed, since a refetch after a flush can repeat an
  // address and its data.
  logic                     track_r;
  logic [      PLANE_W-1:0] track_plane_r;
  logic [       ADDR_W-1:0] track_addr_r;
  logic                     track_publish_r;
  logic [              2:0] track_burst_r;
  logic [   AXI_DATA_W-1:0] track_data_r;
  logic [STAGE_COUNT_W-1:0] track_ahead_r;
  logic [STAGE_COUNT_W-1:0] track_takes_r;
  logic                     head_tracked;
  logic                     pair_tracked;
  logic                     head_same;
  logic                     pair_same;
  logic [STAGE_COUNT_W-1:0] same_staged;

  assign head_tracked = i_take && meta_r[0].plane == track_plane_r &&
      meta_r[0].addr == track_addr_r && data_r[0] == track_data_r;
  assign pair_tracked = i_take && pair_found && o_pair_plane == track_plane_r &&
      o_pair_addr == track_addr_r && o_pair_data == track_data_r;
  assign head_same = i_take && !head_tracked && meta_r[0].plane == track_plane_r;
  assign pair_same = i_take && pair_found && !pair_tracked && o_pair_plane == track_plane_r;

  always_comb begin
    same_staged = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (STAGE_COUNT_W'(i) < count_r && meta_r[i].plane == i_plane) begin
        same_staged = same_staged + 1'b1;
      end
    end
    if (i_take && meta_r[0].plane == i_plane) begin
      same_staged = same_staged - 1'b1;
    end
    if (i_take && pair_found && o_pair_plane == i_plane) begin
      same_staged = same_staged - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (track_r) begin
      if (head_tracked || pair_tracked || flushed(track_plane_r)) begin
        track_r <= 1'b0;
      end
      if (i_take) begin
        track_takes_r <= track_takes_r + 1'b1;
      end
      track_ahead_r <= track_ahead_r - STAGE_COUNT_W'(head_same) - STAGE_COUNT_W'(pair_same);
    end else if (i_push && same_staged == '0 && !flushed(i_plane)) begin
      track_r <= 1'b1;
      track_plane_r <= i_plane;
      track_addr_r <= i_addr;
      track_publish_r <= i_publish;
      track_burst_r <= i_burst;
      track_data_r <= i_data;
      track_ahead_r <= '0;
      track_takes_r <= '0;
    end
  end

  stage_tracked_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r && head_tracked |-> o_head_publish == track_publish_r &&
      o_head_burst == track_burst_r && o_head_live);

  stage_tracked_pair_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r && pair_tracked |-> o_pair_publish == track_publish_r &&
      o_pair_burst == track_burst_r && o_pair_live);

  stage_tracked_in_plane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r |-> (!head_tracked || track_ahead_r == '0) &&
      (!pair_tracked || track_ahead_r == STAGE_COUNT_W'(head_same)) &&
      (head_tracked || pair_tracked ||
       track_ahead_r >= STAGE_COUNT_W'(head_same) + STAGE_COUNT_W'(pair_same)));

  stage_tracked_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r |-> 32'(track_takes_r) < DEPTH);
`endif

endmodule
