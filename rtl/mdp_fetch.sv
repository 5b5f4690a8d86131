// Fetch: address generators, read issue and response checks

module mdp_fetch
  import mdp_pkg::*;
#(
    localparam int unsigned PLANE_W = $clog2(NUM_PLANES),
    localparam int unsigned FREE_W  = $clog2(PBUF_WORDS + 1)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input layer_cfg_t [ NUM_LAYERS-1:0] i_layer_cfg,
    input logic       [ NUM_LAYERS-1:0] i_layer_start,
    input logic       [ NUM_LAYERS-1:0] i_layer_field,
    input logic       [NUM_OUTPUTS-1:0] i_frame_start,
    input logic                         i_wb_start,
    input logic       [  AXI_QOS_W-1:0] i_qos_normal,
    input logic       [  AXI_QOS_W-1:0] i_qos_urgent,

    // AXI read address
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic [ AXI_QOS_W-1:0] o_arqos,
    output logic                  o_arvalid,
    input  logic                  i_arready,

    // AXI read data
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    // Bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           1:0] i_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready,

    // Layer events
    output logic [NUM_LAYERS-1:0] o_layer_hit,
    output logic [NUM_LAYERS-1:0] o_bus_error,

    // Buffer: plane state
    input  logic [NUM_PLANES-1:0]             i_plane_request,
    input  logic [NUM_PLANES-1:0]             i_plane_urgent,
    input  logic [NUM_PLANES-1:0][FREE_W-1:0] i_plane_free,
    output logic [NUM_PLANES-1:0]             o_plane_active,
    input  logic                              i_stage_ready,

    // Buffer: reservations and beats
    output logic                  o_issue_valid,
    output logic [   PLANE_W-1:0] o_issue_plane,
    output logic [           2:0] o_issue_beats,
    output logic                  o_beat_valid,
    output logic [   PLANE_W-1:0] o_beat_plane,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic                  o_beat_publish,
    output logic [           2:0] o_beat_burst
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned LAYER_W = $clog2(NUM_LAYERS);

  // Layer of each plane and whether it is a chroma plane
  localparam logic [NUM_PLANES-1:0][LAYER_W-1:0] PLANE_LAYER = {
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_G1),
    LAYER_W'(LAYER_G0)
  };
  localparam logic [NUM_PLANES-1:0] PLANE_CHROMA = 6'b101000;

  logic [NUM_PLANES-1:0]                  gen_valid;
  logic [NUM_PLANES-1:0][BEAT_ADDR_W-1:0] gen_addr;
  logic [NUM_PLANES-1:0][            2:0] gen_beats;
  logic [NUM_PLANES-1:0]                  gen_take;
  logic [NUM_PLANES-1:0]                  gen_active;
  logic [NUM_PLANES-1:0]                  in_flight;
  logic [NUM_LAYERS-1:0]                  hit_state;
  logic [NUM_LAYERS-1:0]                  draining;
  logic                                   reads_full;
  logic                                   ar_free;
  logic [NUM_PLANES-1:0]                  eligible;
  logic [NUM_PLANES-1:0]                  urgent_eligible;
  logic [NUM_PLANES-1:0]                  candidates;
  logic                                   pick_valid;
  logic [NUM_LAYERS-1:0]                  layer_walk;
  logic [   PLANE_W-1:0]                  pick;
  logic [           2:0]                  pick_beats;
  logic [   PLANE_W-1:0]                  rr_r;
  logic                                   arvalid_r;
  logic                                   issue_valid_r;
  logic [   PLANE_W-1:0]                  issue_plane_r;
  logic [           2:0]                  issue_beats_r;

  // Walk a frame only at a start of the layer's owner
  // A commit that moves or releases a layer also pulses its start, which
  // empties its rings but must not fetch a frame that nothing will show.
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      unique case (i_layer_cfg[l].owner)
        OWNER_OUT0: layer_walk[l] = i_frame_start[0];
        OWNER_OUT1: layer_walk[l] = i_frame_start[1];
        OWNER_WB:   layer_walk[l] = i_wb_start;
        default:    layer_walk[l] = 1'b0;
      endcase
    end
  end

  // One address generator per plane
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_gen
    mdp_fetch_agen #(
        .CHROMA(PLANE_CHROMA[p])
    ) u_agen (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (i_layer_cfg[PLANE_LAYER[p]]),
        .i_start    (i_layer_start[PLANE_LAYER[p]]),
        .i_walk     (layer_walk[PLANE_LAYER[p]]),
        .i_field    (i_layer_field[PLANE_LAYER[p]]),
        .i_abort    (o_layer_hit[PLANE_LAYER[p]]),
        .o_valid    (gen_valid[p]),
        .o_beat_addr(gen_addr[p]),
        .o_beats    (gen_beats[p]),
        .i_take     (gen_take[p]),
        .o_active   (gen_active[p])
    );
  end

  // Keep a plane active until its last reservation has reached the buffer
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_in_flight
    assign in_flight[p] = issue_valid_r && (issue_plane_r == PLANE_W'(p));
    assign o_plane_active[p] = gen_active[p] || in_flight[p];
  end

  // Find the planes that may issue now
  // The buffer's free space and request already count the reservation that
  // leaves the issue register in this cycle.
  assign ar_free = !arvalid_r || i_arready;

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      eligible[p] = gen_valid[p] && i_plane_request[p] &&
          (i_plane_free[p] >= FREE_W'(gen_beats[p])) &&
          !hit_state[PLANE_LAYER[p]] && !draining[PLANE_LAYER[p]] &&
          !i_layer_start[PLANE_LAYER[p]] &&
          !reads_full && ar_free;
    end
    urgent_eligible = eligible & i_plane_urgent;
    candidates = (urgent_eligible != '0) ? urgent_eligible : eligible;
  end

  // Round robin among the candidates, urgent planes first
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int i = NUM_PLANES - 1; i >= 0; i--) begin
      logic [PLANE_W:0] index;
      index = {1'b0, rr_r} + (PLANE_W + 1)'(i);
      if (index >= (PLANE_W + 1)'(NUM_PLANES)) begin
        index = index - (PLANE_W + 1)'(NUM_PLANES);
      end
      if (candidates[index[PLANE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick = index[PLANE_W-1:0];
      end
    end
  end

  assign pick_beats = gen_beats[pick];

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_take
    assign gen_take[p] = pick_valid && (pick == PLANE_W'(p));
  end

  // Load the read address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      rr_r <= '0;
    end else begin
      if (pick_valid) begin
        arvalid_r <= 1'b1;
        rr_r <= (pick == PLANE_W'(NUM_PLANES - 1)) ? '0 : pick + 1'b1;
      end else if (i_arready) begin
        arvalid_r <= 1'b0;
      end
    end
    if (pick_valid) begin
      o_arid   <= AXI_ID_W'(PLANE_LAYER[pick]);
      o_araddr <= {gen_addr[pick], BEAT_SHIFT'(0)};
      o_arlen  <= AXI_LEN_W'(pick_beats - 1'b1);
      o_arqos  <= i_plane_urgent[pick] ? i_qos_urgent : i_qos_normal;
    end
  end

  // No handshake while in reset
  assign o_arvalid = arvalid_r && i_rst_n;

  assign o_arsize  = 3'(BEAT_SHIFT);
  assign o_arburst = 2'b01;
  assign o_arlock  = 1'b0;
  assign o_arcache = 4'b0011;
  assign o_arprot  = 3'b000;

  // Reserve the burst's space in the ring in the cycle its AR is first valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= pick_valid;
    end
    if (pick_valid) begin
      issue_plane_r <= pick;
      issue_beats_r <= pick_beats;
    end
  end

  assign o_issue_valid = issue_valid_r;
  assign o_issue_plane = issue_plane_r;
  assign o_issue_beats = issue_beats_r;

  // Take read data while the staging queue has room
  // RREADY passes the buffer's registered ready through. A second register
  // here would let one more beat arrive after the queue fills than the
  // buffer's staging margin allows.
  assign o_rready = i_stage_ready && i_rst_n;

  // Responses, records and layer errors
  mdp_fetch_ret u_ret (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_layer_start (i_layer_start),
      .i_issue_valid (pick_valid),
      .i_issue_layer (PLANE_LAYER[pick]),
      .i_issue_chroma(PLANE_CHROMA[pick]),
      .i_issue_beats (pick_beats),
      .i_ar_accept   (o_arvalid && i_arready),
      .o_reads_full  (reads_full),
      .i_rid         (i_rid),
      .i_rdata       (i_rdata),
      .i_rerror      (i_rresp[1]),
      .i_rlast       (i_rlast),
      .i_rvalid      (i_rvalid),
      .i_rready      (o_rready),
      .o_hit_state   (hit_state),
      .o_draining    (draining),
      .o_layer_hit   (o_layer_hit),
      .o_bus_error   (o_bus_error),
      .o_beat_valid  (o_beat_valid),
      .o_beat_plane  (o_beat_plane),
      .o_beat_data   (o_beat_data),
      .o_beat_publish(o_beat_publish),
      .o_beat_burst  (o_beat_burst)
  );

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen, o_arqos}
  ));

  ar_within_128_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> (o_arlen < AXI_LEN_W'(AXI_MAX_BEATS)) &&
      ({1'b0, o_araddr[6:5]} + o_arlen[2:0] < 3'd4));

  // The reservation and the AR of a burst leave together, before any of its
  // beats can return through the response registers
  reservation_with_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid |=> o_issue_valid && o_arvalid && o_issue_plane == $past(
      pick
  ) && o_issue_beats == $past(
      pick_beats
  ) && 32'(o_arlen) + 1 == 32'(o_issue_beats) && 32'(o_arid) == 32'(PLANE_LAYER[o_issue_plane]));

  // A burst is picked only within the free space that its ring reports
  // after the reservation in flight, and only while the ring requests
  pick_fits_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid |-> 32'(pick_beats) <= 32'(i_plane_free[pick]) && i_plane_request[pick]);

  ar_id_is_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> 32'(o_arid) < NUM_LAYERS);

endmodule
