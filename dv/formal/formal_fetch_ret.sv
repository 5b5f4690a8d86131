// Read returns: reads in flight, beats credited by ID, errors contained

module formal_fetch_ret
  import mdp_pkg::*;
#(
    parameter  int unsigned MAX_READS   = 4,
    parameter  int unsigned LOST_CYCLES = 16,
    // Responses only for bursts that are outstanding at the AXI interface
    parameter  bit          LEGAL_SLAVE = 1'b1,
    localparam int unsigned LAYER_W     = $clog2(NUM_LAYERS),
    localparam int unsigned PLANE_W     = $clog2(NUM_PLANES),
    localparam int unsigned COUNT_W     = $clog2(MAX_READS + 1),
    localparam int unsigned QUIET_W     = $clog2(LOST_CYCLES + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [NUM_LAYERS-1:0] i_layer_start,
    input logic                  i_issue_valid,
    input logic [   LAYER_W-1:0] i_issue_layer,
    input logic                  i_issue_chroma,
    input logic [           2:0] i_issue_beats,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic                  i_rbit,
    input logic                  i_rerror,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready
);

  logic                  o_reads_full;
  logic [NUM_LAYERS-1:0] o_hit_state;
  logic [NUM_LAYERS-1:0] o_draining;
  logic [NUM_LAYERS-1:0] o_layer_hit;
  logic [NUM_LAYERS-1:0] o_bus_error;
  logic                  o_beat_valid;
  logic [   PLANE_W-1:0] o_beat_plane;
  logic [AXI_DATA_W-1:0] o_beat_data;
  logic                  o_beat_publish;
  logic [           2:0] o_beat_burst;

  // AR register of the fetch: an issued burst waits there for ARREADY
  logic                  ar_valid_r;
  logic [   LAYER_W-1:0] ar_layer_r;
  logic                  ar_accept;
  logic [NUM_LAYERS-1:0] ar_waiting;

  assign ar_accept = ar_valid_r && i_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (i_issue_valid) begin
      ar_valid_r <= 1'b1;
    end else if (i_arready) begin
      ar_valid_r <= 1'b0;
    end
    if (i_issue_valid) begin
      ar_layer_r <= i_issue_layer;
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_waiting
    assign ar_waiting[l] = ar_valid_r && ar_layer_r == LAYER_W'(l);
  end

  // The unit never looks at the data, so one free bit stands for it and only
  // that bit is checked
  mdp_fetch_ret u_ret (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_layer_start (i_layer_start),
      .i_issue_valid (i_issue_valid),
      .i_issue_layer (i_issue_layer),
      .i_issue_chroma(i_issue_chroma),
      .i_issue_beats (i_issue_beats),
      .i_ar_accept   (ar_accept),
      .o_reads_full  (o_reads_full),
      .i_rid         (i_rid),
      .i_rdata       (AXI_DATA_W'(i_rbit)),
      .i_rerror      (i_rerror),
      .i_rlast       (i_rlast),
      .i_rvalid      (i_rvalid),
      .i_rready      (i_rready),
      .o_hit_state   (o_hit_state),
      .o_draining    (o_draining),
      .o_layer_hit   (o_layer_hit),
      .o_bus_error   (o_bus_error),
      .o_beat_valid  (o_beat_valid),
      .o_beat_plane  (o_beat_plane),
      .o_beat_data   (o_beat_data),
      .o_beat_publish(o_beat_publish),
      .o_beat_burst  (o_beat_burst)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Plane of a layer's packed or luma plane and of its chroma plane
  function automatic logic [PLANE_W-1:0] plane_of(input logic [LAYER_W-1:0] layer,
                                                  input logic chroma);
    unique case (layer)
      LAYER_W'(LAYER_G0): return PLANE_W'(PLANE_G0);
      LAYER_W'(LAYER_G1): return PLANE_W'(PLANE_G1);
      LAYER_W'(LAYER_V0): return chroma ? PLANE_W'(PLANE_V0_CHROMA) : PLANE_W'(PLANE_V0_LUMA);
      default:            return chroma ? PLANE_W'(PLANE_V1_CHROMA) : PLANE_W'(PLANE_V1_LUMA);
    endcase
  endfunction

  // Beat taken at the R handshake, classified in the next cycle
  logic                beat_r;
  logic [AXI_ID_W-1:0] beat_id_r;
  logic                beat_bit_r;
  logic                beat_error_r;
  logic                beat_last_r;
  logic                handshake;

  assign handshake = i_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else begin
      beat_r <= handshake;
    end
    if (handshake) begin
      beat_id_r <= i_rid;
      beat_bit_r <= i_rbit;
      beat_error_r <= i_rerror;
      beat_last_r <= i_rlast;
    end
  end

  // Reference records per layer: issued bursts in issue order, with their
  // plane and beats, the beats of the oldest seen so far, the bursts of
  // older epochs, bursts still open at the AXI interface, and the cycles for
  // which the layer has had bursts outstanding without returning a beat.
  // Only the newest burst can still wait for ARREADY, and only accepted
  // bursts are outstanding.
  logic [NUM_LAYERS-1:0][  COUNT_W-1:0]      out_r;
  logic [NUM_LAYERS-1:0][MAX_READS-1:0]      chroma_r;
  logic [NUM_LAYERS-1:0][MAX_READS-1:0][1:0] len_r;
  logic [NUM_LAYERS-1:0][          2:0]      seen_r;
  logic [NUM_LAYERS-1:0][  COUNT_W-1:0]      old_r;
  logic [NUM_LAYERS-1:0][  COUNT_W-1:0]      open_r;
  logic [NUM_LAYERS-1:0][  QUIET_W-1:0]      quiet_r;
  logic [NUM_LAYERS-1:0][  COUNT_W-1:0]      old;
  logic [NUM_LAYERS-1:0][  COUNT_W-1:0]      outstanding;

  // Classify the beat against its layer's oldest burst
  logic [   LAYER_W-1:0]                     layer;
  logic                                      layer_ok;
  logic                                      has_burst;
  logic [           2:0]                     beats;
  logic [           2:0]                     number;
  logic                                      bad;
  logic                                      retire;
  logic                                      current;

  assign layer = LAYER_W'(beat_id_r);
  assign layer_ok = beat_r && 32'(beat_id_r) < NUM_LAYERS;

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_outstanding
    assign outstanding[l] = out_r[l] - COUNT_W'(ar_waiting[l]);
  end

  assign has_burst = outstanding[layer] != '0;
  assign beats = {1'b0, len_r[layer][0]} + 1'b1;
  assign number = seen_r[layer] + 1'b1;
  assign bad = beat_error_r || (beat_last_r && number < beats) ||
      (!beat_last_r && number == beats) || number > beats;
  assign retire = layer_ok && has_burst && beat_last_r;

  // A hit advances the epoch in the cycle that reports it
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      old[l] = o_layer_hit[l] ? out_r[l] : old_r[l];
    end
  end

  assign current = old[layer] == '0 && !i_layer_start[layer];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic push;
      logic pop;
      logic [COUNT_W-1:0] out_next;
      push = i_issue_valid && i_issue_layer == LAYER_W'(l);
      pop = retire && layer == LAYER_W'(l);
      out_next = out_r[l] + COUNT_W'(push) - COUNT_W'(pop);
      if (!i_rst_n) begin
        out_r[l]   <= '0;
        seen_r[l]  <= '0;
        old_r[l]   <= '0;
        open_r[l]  <= '0;
        quiet_r[l] <= '0;
      end else begin
        out_r[l] <= out_next;
        if (pop) begin
          chroma_r[l] <= chroma_r[l] >> 1;
          len_r[l] <= len_r[l] >> 2;
        end
        if (push) begin
          chroma_r[l][32'(out_r[l])-32'(pop)] <= i_issue_chroma;
          len_r[l][32'(out_r[l])-32'(pop)] <= 2'(i_issue_beats - 1'b1);
        end
        if (pop) begin
          seen_r[l] <= '0;
        end else if (layer_ok && has_burst && layer == LAYER_W'(l)) begin
          seen_r[l] <= (seen_r[l] == 3'd4) ? 3'd4 : seen_r[l] + 1'b1;
        end
        if (i_layer_start[l]) begin
          old_r[l] <= out_next;
        end else begin
          old_r[l] <= old[l] - COUNT_W'(pop && old[l] != '0);
        end
        open_r[l] <= open_r[l] + COUNT_W'(ar_accept && ar_waiting[l]) -
            COUNT_W'(handshake && i_rlast && i_rid == AXI_ID_W'(l));
        if (outstanding[l] == '0 || (layer_ok && layer == LAYER_W'(l))) begin
          quiet_r[l] <= '0;
        end else begin
          quiet_r[l] <= quiet_r[l] + 1'b1;
        end
      end
    end
  end

  // What the fetch guarantees: issue only into a free AR register, below
  // the read limit, for a layer that is neither hit, draining nor starting,
  // with one to four beats and a chroma plane only on a video layer. The
  // slave returns a beat of every layer with bursts outstanding in time, so
  // no burst is forgotten, however long an AR waits for ARREADY; the legal
  // slave also returns only bursts that are outstanding.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && i_issue_valid) begin
      assume (!ar_valid_r || i_arready);
      assume (!o_reads_full && !o_hit_state[i_issue_layer] && !o_draining[i_issue_layer] &&
              !i_layer_start[i_issue_layer]);
      assume (i_issue_beats != '0 && i_issue_beats <= 3'd4);
      assume (!i_issue_chroma || 32'(i_issue_layer) >= LAYER_V0);
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      assume (32'(quiet_r[l]) + 1 < LOST_CYCLES);
    end
    if (LEGAL_SLAVE && i_rst_n && handshake) begin
      assume (32'(i_rid) < NUM_LAYERS && open_r[LAYER_W'(i_rid)] != '0);
    end
  end

  // Expected outcome of the beat, registered with the unit's own outputs
  logic                  expect_ok_r;
  logic                  expect_write_r;
  logic [   PLANE_W-1:0] expect_plane_r;
  logic                  expect_bit_r;
  logic                  expect_last_r;
  logic [           2:0] expect_beats_r;
  logic [NUM_LAYERS-1:0] beat_of_r;
  logic [NUM_LAYERS-1:0] error_hit_r;

  always_ff @(posedge i_clk) begin
    expect_ok_r <= i_rst_n && layer_ok && has_burst && !bad && current;
    expect_write_r <= i_rst_n && layer_ok && has_burst && !bad && current && !o_hit_state[layer] &&
        !o_layer_hit[layer];
    expect_plane_r <= plane_of(layer, chroma_r[layer][0]);
    expect_bit_r <= beat_bit_r;
    expect_last_r <= beat_last_r;
    expect_beats_r <= beats;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      beat_of_r[l] <= i_rst_n && layer_ok && layer == LAYER_W'(l);
      error_hit_r[l] <= i_rst_n && layer_ok && layer == LAYER_W'(l) && has_burst && beat_error_r &&
          current && !o_hit_state[l] && !o_layer_hit[l];
    end
  end

  // Every beat written is a good beat of the current epoch, credited to the
  // plane of its ID's oldest burst, with its data, last flag and burst size
  beat_credited :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !o_beat_valid ||
      (expect_ok_r && o_beat_plane == expect_plane_r && o_beat_data[0] == expect_bit_r &&
       o_beat_publish == expect_last_r &&
       o_beat_burst == expect_beats_r));

  // and every good beat of a layer that is not hit is written
  beat_written :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !expect_write_r || o_beat_valid);

  // An error on any beat, the last one included, hits its layer, and a hit
  // or error event lands only on the layer of the beat's ID
  error_hits_layer :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || (error_hit_r & ~o_layer_hit) == '0);

  hit_only_own_layer :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      ((o_layer_hit | o_bus_error) & ~beat_of_r) == '0);

  // Reads in flight never exceed the limit
  logic [COUNT_W+2:0] in_flight;
  logic [COUNT_W+2:0] open_total;

  always_comb begin
    in_flight  = '0;
    open_total = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      in_flight  = in_flight + (COUNT_W + 3)'(out_r[l]);
      open_total = open_total + (COUNT_W + 3)'(open_r[l]);
    end
  end

  reads_within_limit :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (32'(in_flight) <= MAX_READS && o_reads_full == (32'(in_flight) == MAX_READS) &&
       (!LEGAL_SLAVE || 32'(open_total) <= MAX_READS)));

  // With a legal slave a burst is open at the AXI interface from its AR
  // handshake until its RLAST beat is taken, which retires it a cycle later
  logic [NUM_LAYERS-1:0] retiring;

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_retiring
    assign retiring[l] = beat_r && beat_last_r && beat_id_r == AXI_ID_W'(l);
  end

  open_until_retired :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !LEGAL_SLAVE ||
      (open_r[0] + COUNT_W'(retiring[0]) == outstanding[0] &&
       open_r[1] + COUNT_W'(retiring[1]) == outstanding[1] &&
       open_r[2] + COUNT_W'(retiring[2]) == outstanding[2] &&
       open_r[3] + COUNT_W'(retiring[3]) == outstanding[3]));

  // Epochs stay within the records
  epochs_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !started_r ||
      (old_r[0] <= out_r[0] && old_r[1] <= out_r[1] && old_r[2] <= out_r[2] &&
       old_r[3] <= out_r[3]));

endmodule
