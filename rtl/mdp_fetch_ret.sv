// Read response tracking

module mdp_fetch_ret
  import mdp_pkg::*;
#(
    // Reduced by the proofs only
    parameter  int unsigned MAX_READS   = AXI_MAX_READS,
    // Bursts of an ID that has returned nothing for this long are lost. The
    // time is well above the longest legal wait (a 4 us stall, 1.5 us of
    // latency and 128 bursts queued ahead at the bandwidth cap).
    parameter  int unsigned LOST_CYCLES = 8192,
    localparam int unsigned PLANE_W     = $clog2(NUM_PLANES),
    localparam int unsigned LAYER_W     = $clog2(NUM_LAYERS),
    localparam int unsigned READS_W     = $clog2(MAX_READS + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [NUM_LAYERS-1:0] i_layer_start,

    // Bursts loaded into the AR register, and the AR handshake
    input  logic               i_issue_valid,
    input  logic [LAYER_W-1:0] i_issue_layer,
    input  logic               i_issue_chroma,
    input  logic [        2:0] i_issue_beats,
    input  logic               i_ar_accept,
    output logic               o_reads_full,

    // AXI read data
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic                  i_rerror,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready,

    // Layer state and events
    output logic [NUM_LAYERS-1:0] o_hit_state,
    output logic [NUM_LAYERS-1:0] o_draining,
    output logic [NUM_LAYERS-1:0] o_layer_hit,
    output logic [NUM_LAYERS-1:0] o_bus_error,

    // Beats for the buffer
    output logic                  o_beat_valid,
    output logic [   PLANE_W-1:0] o_beat_plane,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic                  o_beat_publish,
    output logic [           2:0] o_beat_burst
);

  localparam int unsigned RECORD_W = 3;
  localparam logic [NUM_PLANES-1:0][LAYER_W-1:0] PLANE_LAYER = {
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_G1),
    LAYER_W'(LAYER_G0)
  };
  localparam int unsigned LEVEL_W = $clog2(MAX_READS + 1);
  localparam logic [READS_W-1:0] READS_MAX = READS_W'(MAX_READS);
  localparam int unsigned QUIET_W = $clog2(LOST_CYCLES);
  localparam logic [QUIET_W-1:0] QUIET_MAX = QUIET_W'(LOST_CYCLES - 1);

  // Record of one burst: chroma plane, beats minus one
  typedef struct packed {
    logic       chroma;
    logic [1:0] len;
  } record_t;

  // R register
  logic                                  rq_valid_r;
  logic    [  AXI_ID_W-1:0]              rq_id_r;
  logic    [AXI_DATA_W-1:0]              rq_data_r;
  logic                                  rq_error_r;
  logic                                  rq_last_r;

  // Per-layer tables
  logic    [NUM_LAYERS-1:0]              rec_push;
  logic    [NUM_LAYERS-1:0]              rec_pop;
  logic    [NUM_LAYERS-1:0]              rec_valid;
  logic    [NUM_LAYERS-1:0]              rec_ready;
  record_t [NUM_LAYERS-1:0]              rec_head;
  logic    [NUM_LAYERS-1:0][LEVEL_W-1:0] rec_level;
  logic    [NUM_LAYERS-1:0][LEVEL_W-1:0] stale_r;
  logic    [NUM_LAYERS-1:0][        2:0] count_r;
  logic    [NUM_LAYERS-1:0]              bad_r;
  logic    [NUM_LAYERS-1:0]              stray_r;
  logic    [NUM_LAYERS-1:0]              hit_r;
  logic    [NUM_LAYERS-1:0][QUIET_W-1:0] quiet_r;
  logic    [NUM_LAYERS-1:0]              beat_of;
  logic    [NUM_LAYERS-1:0]              lost;
  logic    [NUM_LAYERS-1:0]              lost_current;
  logic    [NUM_LAYERS-1:0]              event_of;
  logic    [NUM_LAYERS-1:0]              epoch_end;
  logic    [   READS_W-1:0]              reads_lost;
  logic    [   READS_W-1:0]              reads_r;
  record_t                               issue_record;

  // Burst in the AR register, not yet accepted
  logic                                  wait_valid_r;
  logic    [   LAYER_W-1:0]              wait_layer_r;
  record_t                               wait_record_r;
  logic                                  wait_old_r;

  // Classification of the R register
  logic                                  rq_layer_ok;
  logic    [   LAYER_W-1:0]              rq_layer;
  logic                                  has_record;
  logic                                  stale;
  logic    [           2:0]              beats;
  logic    [           2:0]              beat_number;
  logic                                  resp_error;
  logic                                  early_last;
  logic                                  late_last;
  logic                                  beyond;
  logic                                  retire;
  logic                                  event_now;
  logic                                  hit_cause;
  logic                                  write_beat;
  logic    [NUM_LAYERS-1:0]              hit_now;

  // Capture a beat at the handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
    end else begin
      rq_valid_r <= i_rvalid && i_rready;
    end
    if (i_rvalid && i_rready) begin
      rq_id_r <= i_rid;
      rq_data_r <= i_rdata;
      rq_error_r <= i_rerror;
      rq_last_r <= i_rlast;
    end
  end

  // Hold the record of the burst in the AR register
  // A burst is outstanding only from its AR handshake, so its record waits
  // here, where a time-out cannot drop it. It belongs to an older epoch when
  // its layer's epoch ends before the handshake.
  assign issue_record = '{chroma: i_issue_chroma, len: 2'(i_issue_beats - 1'b1)};
  assign epoch_end = i_layer_start | hit_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= 1'b0;
      wait_old_r   <= 1'b0;
    end else if (i_issue_valid) begin
      wait_valid_r <= 1'b1;
      wait_old_r   <= epoch_end[i_issue_layer];
    end else begin
      wait_valid_r <= wait_valid_r && !i_ar_accept;
      wait_old_r   <= wait_old_r || epoch_end[wait_layer_r];
    end
    if (i_issue_valid) begin
      wait_layer_r  <= i_issue_layer;
      wait_record_r <= issue_record;
    end
  end

  // Records of accepted bursts, one in-order FIFO per layer
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_records
    assign rec_push[l] = i_ar_accept && (wait_layer_r == LAYER_W'(l));
    assign rec_pop[l]  = retire && (rq_layer == LAYER_W'(l));

    mdp_fifo #(
        .WIDTH(RECORD_W),
        .DEPTH(MAX_READS)
    ) u_records (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !lost[l]),
        .i_valid(rec_push[l]),
        .o_ready(rec_ready[l]),
        .i_data (wait_record_r),
        .o_valid(rec_valid[l]),
        .i_ready(rec_pop[l]),
        .o_data (rec_head[l]),
        .o_level(rec_level[l])
    );
  end

  // Classify the beat against its layer's oldest record
  assign rq_layer_ok = rq_valid_r && (32'(rq_id_r) < NUM_LAYERS);
  assign rq_layer = LAYER_W'(rq_id_r);
  assign has_record = rec_valid[rq_layer];
  assign stale = (stale_r[rq_layer] != '0) || i_layer_start[rq_layer];
  assign beats = {1'b0, rec_head[rq_layer].len} + 1'b1;
  assign beat_number = (count_r[rq_layer] == 3'd4) ? 3'd5 : count_r[rq_layer] + 1'b1;
  assign resp_error = rq_error_r;
  assign early_last = rq_last_r && (beat_number < beats);
  assign late_last = !rq_last_r && (beat_number == beats);
  assign beyond = beat_number > beats;

  always_comb begin
    retire     = 1'b0;
    event_now  = 1'b0;
    hit_cause  = 1'b0;
    write_beat = 1'b0;
    if (rq_layer_ok) begin
      if (!has_record) begin
        event_now = !stray_r[rq_layer];
        hit_cause = 1'b1;
      end else begin
        retire = rq_last_r;
        if (resp_error || early_last || late_last || beyond) begin
          event_now = !bad_r[rq_layer];
          hit_cause = !stale;
        end else begin
          write_beat = !stale;
        end
      end
    end
  end

  // Forget the accepted bursts of an ID that has gone quiet, one layer per
  // cycle; a lost burst of the current epoch hits the layer
  // Each accepted burst starts the quiet time again, so a burst that waited
  // for ARREADY is never forgotten with older quiet ones. In a frame start
  // the lost bursts belong to the epoch that ends.
  always_comb begin
    reads_lost = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      beat_of[l] = rq_layer_ok && (rq_layer == LAYER_W'(l));
      lost[l] = (quiet_r[l] == QUIET_MAX) && !beat_of[l] && !rec_push[l] && (reads_lost == '0);
      lost_current[l] = lost[l] && (stale_r[l] != rec_level[l]) && !i_layer_start[l];
      if (lost[l]) begin
        reads_lost = READS_W'(rec_level[l]);
      end
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_hit
    assign hit_now[l] = ((hit_cause && beat_of[l]) || lost_current[l]) && !hit_r[l] &&
        !i_layer_start[l];
    assign event_of[l] = (event_now && beat_of[l]) || lost_current[l];
    assign o_draining[l] = (stale_r[l] != '0) || (quiet_r[l] == QUIET_MAX) ||
        (wait_valid_r && wait_old_r && (wait_layer_r == LAYER_W'(l)));
  end

  // Update the per-layer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
      quiet_r <= '0;
      count_r <= '0;
      bad_r   <= '0;
      stray_r <= '0;
      hit_r   <= '0;
    end else begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (lost[l]) begin
          stale_r[l] <= '0;
        end else if (epoch_end[l]) begin
          stale_r[l] <= rec_level[l] + LEVEL_W'(rec_push[l]) - LEVEL_W'(rec_pop[l]);
        end else begin
          stale_r[l] <= stale_r[l] + LEVEL_W'(rec_push[l] && wait_old_r) -
              LEVEL_W'(rec_pop[l] && (stale_r[l] != '0));
        end
        if ((rec_level[l] == '0) || beat_of[l] || rec_push[l] || lost[l]) begin
          quiet_r[l] <= '0;
        end else if (quiet_r[l] != QUIET_MAX) begin
          quiet_r[l] <= quiet_r[l] + 1'b1;
        end
        if (i_layer_start[l]) begin
          hit_r[l] <= 1'b0;
        end else if (hit_now[l]) begin
          hit_r[l] <= 1'b1;
        end
        if (lost[l]) begin
          count_r[l] <= '0;
          bad_r[l]   <= 1'b0;
        end else if (beat_of[l]) begin
          if (!has_record) begin
            stray_r[l] <= !rq_last_r;
          end else begin
            stray_r[l] <= 1'b0;
            if (retire) begin
              count_r[l] <= '0;
              bad_r[l]   <= 1'b0;
            end else begin
              count_r[l] <= (count_r[l] == 3'd4) ? 3'd4 : count_r[l] + 1'b1;
              bad_r[l]   <= bad_r[l] || event_now;
            end
          end
        end
      end
    end
  end

  // Count bursts in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(i_issue_valid) - READS_W'(retire) - reads_lost;
    end
  end

  assign o_reads_full = reads_r == READS_MAX;

  // Register events and the beat for the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_layer_hit  <= '0;
      o_bus_error  <= '0;
      o_beat_valid <= 1'b0;
    end else begin
      o_layer_hit  <= hit_now;
      o_bus_error  <= event_of;
      o_beat_valid <= write_beat;
    end
    if (write_beat) begin
      o_beat_plane   <= layer_plane(rq_layer, rec_head[rq_layer].chroma);
      o_beat_data    <= rq_data_r;
      o_beat_publish <= rq_last_r;
      o_beat_burst   <= beats;
    end
  end

  assign o_hit_state = hit_r;

  // Plane of a layer's packed or luma plane and of its chroma plane
  function automatic logic [PLANE_W-1:0] layer_plane(input logic [LAYER_W-1:0] layer,
                                                     input logic chroma);
    unique case (layer)
      LAYER_W'(LAYER_G0): return PLANE_W'(PLANE_G0);
      LAYER_W'(LAYER_G1): return PLANE_W'(PLANE_G1);
      LAYER_W'(LAYER_V0): return chroma ? PLANE_W'(PLANE_V0_CHROMA) : PLANE_W'(PLANE_V0_LUMA);
      default:            return chroma ? PLANE_W'(PLANE_V1_CHROMA) : PLANE_W'(PLANE_V1_LUMA);
    endcase
  endfunction

  no_issue_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> !o_draining[i_issue_layer]);

  // One AR waits at a time, and only a waiting AR is accepted
  issue_into_free_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> !wait_valid_r || i_ar_accept);

  accept_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_accept |-> wait_valid_r);

  // An older waiting burst comes after only older records
  old_wait_behind_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_valid_r && wait_old_r |-> stale_r[wait_layer_r] == rec_level[wait_layer_r]);

  records_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_push & ~rec_ready) == '0);

  reads_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> (reads_r != READS_MAX));

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_check
    stale_within_records :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r[l] <= rec_level[l]);

    // An error on any beat of a current burst, the last one included, hits
    // the layer of its ID, and a hit or error event needs a beat of that ID
    error_hits_layer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_of[l] && has_record && resp_error && !stale && !hit_r[l] |=> o_layer_hit[l]);

    hit_only_own_layer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(beat_of[l] || lost[l]) |=> !o_layer_hit[l] && !o_bus_error[l]);
  end

  // Reads in flight are the records of every layer and the waiting burst,
  // never above the limit
  always_comb begin
    logic [READS_W+1:0] records;
    records = (READS_W + 2)'(wait_valid_r);
    for (int l = 0; l < NUM_LAYERS; l++) begin
      records = records + (READS_W + 2)'(rec_level[l]);
    end
    reads_are_records :
    assert (!i_rst_n || (records == (READS_W + 2)'(reads_r) && reads_r <= READS_MAX));
  end

  // A beat is written only for a plane of its ID's layer, with its data
  beat_credited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_beat |=> o_beat_valid && 32'(o_beat_plane) < NUM_PLANES &&
      PLANE_LAYER[o_beat_plane] == $past(
      rq_layer
  ) && o_beat_data == $past(
      rq_data_r
  ) && !$past(
      resp_error
  ));

endmodule
