// Pixel buffer write side: every accepted beat written once, in its own ring
//
// The solver tags one accepted beat of free plane and data and the harness
// follows it to its write in the RAM. Each plane's ring is followed by a
// reference kept since the plane's last flush. The properties and lemmas fall
// into groups; a run checks the groups of CHECK and assumes that the others
// held in every earlier cycle (see pbuf.sby).

module formal_pbuf
  import mdp_pkg::*;
#(
    // Depth of the staging queue, as given to mdp_pbuf
    parameter  int unsigned DEPTH   = 8,
    // Cover instead of prove: 1 the tagged beat's ways, 2 a whole strip
    // walk of a rotated plane
    parameter  int unsigned COVER   = 0,
    // Groups of properties that this run checks; it assumes that the others
    // held in every earlier cycle (see the task list of pbuf.sby)
    parameter  logic [14:0] CHECK   = '1,
    localparam int unsigned PLANE_W = $clog2(NUM_PLANES),
    localparam int unsigned ADDR_W  = PBUF_WORD_AW,
    localparam int unsigned FILL_W  = $clog2(PBUF_WORDS + 1),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned COLUMNS = 2,
    localparam int unsigned ROW_W   = PBUF_WORD_AW - 1
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input layer_cfg_t [NUM_LAYERS-1:0]                      i_layer_cfg,
    input logic       [NUM_LAYERS-1:0]                      i_layer_start,
    input logic       [NUM_LAYERS-1:0]                      i_layer_hit,
    input logic       [NUM_LAYERS-1:0]                      i_layer_field,
    input logic       [NUM_PLANES-1:0]                      i_plane_active,
    input logic                                             i_issue_valid,
    input logic       [   PLANE_W-1:0]                      i_issue_plane,
    input logic       [           2:0]                      i_issue_beats,
    input logic                                             i_beat_valid,
    input logic       [   PLANE_W-1:0]                      i_beat_plane,
    input logic       [AXI_DATA_W-1:0]                      i_beat_data,
    input logic                                             i_beat_publish,
    input logic       [           2:0]                      i_beat_burst,
    input logic       [NUM_PLANES-1:0]                      i_pb_room,
    // The solver tags the first accepted beat for which this is high
    input logic                                             i_tag,
    // Buffer state, tied to the buffer's own registers and wires by the proof
    // script so that induction can relate it to the reference
    input logic       [NUM_PLANES-1:0][ ADDR_W-1:0]         i_state_ring_base,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_ring_size,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_ring_wr,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_ring_level,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_ring_used,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_ring_free,
    input logic       [NUM_PLANES-1:0][ ADDR_W-1:0]         i_state_write_addr,
    input logic       [NUM_PLANES-1:0][        3:0]         i_state_publish,
    input logic       [NUM_PLANES-1:0][        2:0]         i_state_release,
    input logic       [   COUNT_W-1:0]                      i_state_count,
    input logic       [     DEPTH-1:0][PLANE_W+ADDR_W+5-1:0] i_state_meta,
    input logic       [     DEPTH-1:0][ AXI_DATA_W-1:0]     i_state_data,
    input logic                                             i_state_take,
    input logic                                             i_state_wslot,
    input logic       [   PLANE_W-1:0]                      i_state_rr,
    input logic                                             i_state_cmd_write,
    input logic       [   COLUMNS-1:0]                      i_state_cmd_wvalid,
    input logic       [   COLUMNS-1:0][    PLANE_W-1:0]     i_state_cmd_wplane,
    input logic       [   COLUMNS-1:0][      ROW_W-1:0]     i_state_cmd_row,
    input logic       [   COLUMNS-1:0][ AXI_DATA_W-1:0]     i_state_cmd_wdata,
    input logic       [   COLUMNS-1:0]                      i_state_cmd_wpublish,
    input logic       [   COLUMNS-1:0][            2:0]     i_state_cmd_wburst,
    input logic                                             i_state_cmd_read,
    input logic       [   PLANE_W-1:0]                      i_state_cmd_rplane,
    input logic       [           1:0]                      i_state_cmd_rwords,
    input logic       [   COLUMNS-1:0]                      i_state_write_live,
    input logic       [NUM_PLANES-1:0]                      i_state_pass_rotated,
    input logic       [NUM_PLANES-1:0][        2:0]         i_state_pass_state,
    input logic       [NUM_PLANES-1:0][        2:0]         i_state_pass_release,
    input logic       [NUM_PLANES-1:0][ FILL_W-1:0]         i_state_pass_need,
    input logic       [NUM_PLANES-1:0]                      i_state_pass_ready,
    input logic       [NUM_PLANES-1:0]                      i_state_pass_acted,
    input logic       [NUM_PLANES-1:0]                      i_state_pass_last,
    input logic       [           2:0]                      i_state_cmd_rrelease
);

  localparam int unsigned SEG_WORDS = PBUF_SEG_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned TILE_WORDS = TILE_BYTES / AXI_BEAT_BYTES;
  // Cycles from the acceptance of a beat to its write at the latest
  localparam int unsigned WRITE_BOUND = 2 * DEPTH + 1;
  localparam logic [NUM_PLANES-1:0][1:0] PLANE_LAYER = {
    2'(LAYER_V1), 2'(LAYER_V1), 2'(LAYER_V0), 2'(LAYER_V0), 2'(LAYER_G1), 2'(LAYER_G0)
  };
  localparam logic [NUM_PLANES-1:0] PLANE_CHROMA = 6'b101000;

  // Pass sequencer states as mdp_pbuf_pass codes them
  localparam logic [2:0] PASS_IDLE = 3'd0;
  localparam logic [2:0] PASS_READ = 3'd2;
  localparam logic [2:0] PASS_SKIP = 3'd3;
  localparam logic [2:0] PASS_DONE = 3'd4;

  // Staged beat as the staging queue keeps it
  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [ADDR_W-1:0]  addr;
    logic               publish;
    logic [2:0]         burst;
    logic               dead;
  } meta_t;

  logic [NUM_PLANES-1:0]                        o_plane_request;
  logic [NUM_PLANES-1:0]                        o_plane_urgent;
  logic [NUM_PLANES-1:0][     FILL_W-1:0]       o_plane_free;
  logic                                         o_stage_ready;
  logic [NUM_PLANES-1:0]                        o_pb_valid;
  logic [PBUF_GRANT_WORDS-1:0]                  o_pb_wvalid;
  logic [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0]  o_pb_data;
  logic [NUM_PLANES-1:0]                        o_starved;
  logic                                         o_urgent;

  logic                                         started_r = 1'b0;
  logic [AXI_DATA_W-1:0]                        data;
  logic [NUM_PLANES-1:0]                        flush;
  logic [NUM_PLANES-1:0]                        load;
  logic                                         stage_push;
  logic [NUM_PLANES-1:0]                        accept;
  logic [NUM_PLANES-1:0][2:0]                   reserve;
  logic [NUM_PLANES-1:0][3:0]                   inflight;
  meta_t [DEPTH-1:0]                            meta;

  // Bit 0 of the data marks the tagged beat, and the next DATA_BITS - 1 bits
  // keep their free value. The buffer moves every data bit alike and never
  // looks at the data, so the other bits are left at zero.
  localparam int unsigned DATA_BITS = 8;
  logic                                         tag_push;
  assign data = AXI_DATA_W'({i_beat_data[DATA_BITS-1:1], tag_push});

  mdp_pbuf u_pbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer_cfg    (i_layer_cfg),
      .i_layer_start  (i_layer_start),
      .i_layer_hit    (i_layer_hit),
      .i_layer_field  (i_layer_field),
      .i_plane_active (i_plane_active),
      .o_plane_request(o_plane_request),
      .o_plane_urgent (o_plane_urgent),
      .o_plane_free   (o_plane_free),
      .o_stage_ready  (o_stage_ready),
      .i_issue_valid  (i_issue_valid),
      .i_issue_plane  (i_issue_plane),
      .i_issue_beats  (i_issue_beats),
      .i_beat_valid   (i_beat_valid),
      .i_beat_plane   (i_beat_plane),
      .i_beat_data    (data),
      .i_beat_publish (i_beat_publish),
      .i_beat_burst   (i_beat_burst),
      .o_pb_valid     (o_pb_valid),
      .o_pb_wvalid    (o_pb_wvalid),
      .o_pb_data      (o_pb_data),
      .i_pb_room      (i_pb_room),
      .o_starved      (o_starved),
      .o_urgent       (o_urgent)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Traffic of each plane as the buffer sees it
  assign meta = i_state_meta;
  assign stage_push = i_beat_valid && !flush[i_beat_plane];

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_traffic
    assign flush[p] = i_layer_start[PLANE_LAYER[p]] || i_layer_hit[PLANE_LAYER[p]];
    assign load[p] = i_layer_start[PLANE_LAYER[p]];
    assign accept[p] = stage_push && (i_beat_plane == PLANE_W'(p));
    assign reserve[p] = (i_issue_valid && (i_issue_plane == PLANE_W'(p))) ? i_issue_beats : '0;
    // A grant is read and released in the next cycle. A pass of a rotated
    // plane releases in the next cycle the tile that its strip's last pass
    // reads or that a skipped strip drops.
    assign inflight[p] = 4'((i_state_cmd_read && (i_state_cmd_rplane == PLANE_W'(p))) ?
        (i_state_pass_rotated[p] ? i_state_cmd_rrelease : 3'(i_state_cmd_rwords)) : 3'd0) +
        4'(i_state_pass_release[p]);
  end

  // Reference of each plane since its last flush: the ring as loaded, words
  // reserved and not yet arrived, arrived and not yet published, beats of the
  // burst that is arriving, and the ring offset of the next beat
  logic [NUM_PLANES-1:0][ADDR_W-1:0] ring_base_r;
  logic [NUM_PLANES-1:0][FILL_W-1:0] ring_size_r;
  logic [NUM_PLANES-1:0]             ring_ok_r;
  logic [NUM_PLANES-1:0][FILL_W-1:0] unarrived_r;
  logic [NUM_PLANES-1:0][FILL_W-1:0] unpublished_r;
  logic [NUM_PLANES-1:0][       1:0] in_burst_r;
  logic [NUM_PLANES-1:0][FILL_W-1:0] write_offset_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (!i_rst_n) begin
        ring_base_r[p] <= '0;
        ring_size_r[p] <= '0;
        ring_ok_r[p]   <= 1'b0;
      end else if (load[p]) begin
        ring_base_r[p] <= ADDR_W'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].base) *
            ADDR_W'(SEG_WORDS);
        ring_size_r[p] <= FILL_W'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].size) *
            FILL_W'(SEG_WORDS);
        ring_ok_r[p] <= (i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].size != '0) &&
            (32'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].base) +
             32'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].size) <= PBUF_SEGS);
      end
      if (!i_rst_n || flush[p]) begin
        unarrived_r[p]    <= '0;
        unpublished_r[p]  <= '0;
        in_burst_r[p]     <= '0;
        write_offset_r[p] <= '0;
      end else begin
        unarrived_r[p]   <= unarrived_r[p] + FILL_W'(reserve[p]) - FILL_W'(accept[p]);
        unpublished_r[p] <= unpublished_r[p] + FILL_W'(accept[p]) - FILL_W'(i_state_publish[p]);
        if (accept[p]) begin
          in_burst_r[p] <= i_beat_publish ? 2'd0 : in_burst_r[p] + 1'b1;
          write_offset_r[p] <= (write_offset_r[p] + 1'b1 == ring_size_r[p]) ? '0 :
              write_offset_r[p] + 1'b1;
        end
      end
    end
  end

  // Ready as the fetch saw it one and two cycles ago
  logic ready_1_r;
  logic ready_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_1_r <= 1'b0;
      ready_2_r <= 1'b0;
    end else begin
      ready_1_r <= o_stage_ready;
      ready_2_r <= ready_1_r;
    end
  end

  // What the fetch and the checker guarantee
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && i_issue_valid) begin
      // A burst of one to four beats is issued only for a plane whose ring,
      // as loaded at its layer's last start, the checker accepted (a ring of
      // at least one segment inside the buffer), only within the plane's
      // free space, and never in a cycle that starts or hits its layer
      assume (32'(i_issue_plane) < NUM_PLANES && i_issue_beats != '0 && i_issue_beats <= 3'd4);
      assume (ring_ok_r[i_issue_plane] && !flush[i_issue_plane]);
      assume (32'(i_issue_beats) <= 32'(i_state_ring_free[i_issue_plane]));
    end
    if (i_rst_n && i_beat_valid) begin
      // A beat leaves the fetch two cycles after its R handshake, which it
      // takes only while the buffer is ready
      assume (32'(i_beat_plane) < NUM_PLANES && ready_2_r);
      // Space is reserved when a burst is issued, and the fetch drops the
      // beats of bursts issued before the last start or hit of the layer, so
      // a beat arrives only for space reserved since its plane's last flush.
      // A plane's bursts return in order without interleaving, so the beat
      // that publishes a burst (its last) carries the number of the burst's
      // beats, and a burst has at most four beats.
      if (!flush[i_beat_plane]) begin
        assume (unarrived_r[i_beat_plane] != '0);
        if (i_beat_publish) begin
          assume (i_beat_burst == 3'(in_burst_r[i_beat_plane]) + 3'd1);
        end else begin
          assume (in_burst_r[i_beat_plane] != 2'd3);
        end
      end
    end
  end

  // Follow the tagged beat
  logic                  tagged_r;
  logic                  written_r;
  logic                  flushed_r;
  logic [   PLANE_W-1:0] tag_plane_r;
  logic [    ADDR_W-1:0] tag_addr_r;
  logic [AXI_DATA_W-1:0] tag_data_r;
  logic                  tag_publish_r;
  logic [           2:0] tag_burst_r;
  logic [    FILL_W-1:0] tag_offset_r;
  // Words of its plane that arrived before it and are not yet read, beats of
  // its plane that arrived after it, cycles since it arrived and takes from
  // the staging queue since then
  logic [          31:0] tag_unread_r;
  logic [          31:0] tag_after_r;
  logic [          31:0] tag_age_r;
  logic [          31:0] tag_takes_r;
  logic                  pending;
  logic [COLUMNS-1:0]    tag_write;
  logic [          31:0] plane_unread;

  assign tag_push = stage_push && i_tag && !tagged_r;
  assign pending = tagged_r && !written_r && !flushed_r;
  assign plane_unread = 32'(unpublished_r[tag_plane_r]) + 32'(i_state_ring_level[tag_plane_r]) +
      32'(inflight[tag_plane_r]);

  for (genvar c = 0; c < COLUMNS; c++) begin : g_tag_write
    assign tag_write[c] = i_state_write_live[c] && i_state_cmd_wdata[c][0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r  <= 1'b0;
      written_r <= 1'b0;
      flushed_r <= 1'b0;
    end else if (tag_push) begin
      tagged_r      <= 1'b1;
      tag_plane_r   <= i_beat_plane;
      tag_addr_r    <= i_state_write_addr[i_beat_plane];
      tag_data_r    <= data;
      tag_publish_r <= i_beat_publish;
      tag_burst_r   <= i_beat_burst;
      tag_offset_r  <= write_offset_r[i_beat_plane];
      tag_unread_r  <= 32'(unpublished_r[i_beat_plane]) +
          32'(i_state_ring_level[i_beat_plane]) + 32'(inflight[i_beat_plane]) -
          32'(i_state_release[i_beat_plane]);
      tag_after_r   <= '0;
      tag_age_r     <= 32'd1;
      tag_takes_r   <= '0;
    end else if (tagged_r) begin
      if (tag_write != '0) begin
        written_r <= 1'b1;
      end
      if (flush[tag_plane_r]) begin
        flushed_r <= 1'b1;
      end
      if (pending) begin
        tag_unread_r <= tag_unread_r - 32'(i_state_release[tag_plane_r]);
        tag_after_r  <= tag_after_r + 32'(accept[tag_plane_r]);
        tag_age_r    <= tag_age_r + 1'b1;
        tag_takes_r  <= tag_takes_r + 32'(i_state_take);
      end
    end
  end

  // Where the tagged beat is: in a staged beat or a column of the RAM command
  logic [DEPTH-1:0]         stage_tag;
  logic [COLUMNS-1:0]       cmd_tag;
  logic [DEPTH-1:0]         staged;
  logic [DEPTH+COLUMNS-1:0] tag_places;

  for (genvar i = 0; i < DEPTH; i++) begin : g_staged
    assign staged[i] = COUNT_W'(i) < i_state_count;
    assign stage_tag[i] = staged[i] && i_state_data[i][0];
  end

  for (genvar c = 0; c < COLUMNS; c++) begin : g_cmd
    assign cmd_tag[c] = i_state_cmd_wvalid[c] && i_state_cmd_wdata[c][0];
  end

  assign tag_places = {stage_tag, cmd_tag};

  // Publishes of a plane still to come: the beats of its arriving burst and
  // the bursts of its staged and commanded last beats
  localparam int unsigned SUM_W = 8;
  logic [NUM_PLANES-1:0][SUM_W-1:0] to_publish;

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      to_publish[p] = SUM_W'(in_burst_r[p]);
      for (int i = 0; i < DEPTH; i++) begin
        if (staged[i] && meta[i].plane == PLANE_W'(p) && !meta[i].dead && meta[i].publish) begin
          to_publish[p] = to_publish[p] + SUM_W'(meta[i].burst);
        end
      end
      for (int c = 0; c < COLUMNS; c++) begin
        if (i_state_cmd_wvalid[c] && i_state_cmd_wplane[c] == PLANE_W'(p) &&
            i_state_cmd_wpublish[c]) begin
          to_publish[p] = to_publish[p] + SUM_W'(i_state_cmd_wburst[c]);
        end
      end
    end
  end

  // Each property is a signal, which holds vacuously in reset and in the
  // first cycle, checked by the runs whose CHECK has its group
  localparam int unsigned QUEUE = 0;  // staging queue, ready, command slots, ring settings
  localparam int unsigned TAG = 1;  // where the tagged beat is
  localparam int unsigned PROPS = 2;  // the properties of the write side
  localparam int unsigned RING = 3;  // plane p's reserved space: RING + p
  localparam int unsigned PUBLISHES = RING + NUM_PLANES;  // and its publishes: PUBLISHES + p
  localparam int unsigned GROUPS = PUBLISHES + NUM_PLANES;
  localparam int unsigned ACC_W = FILL_W + 2;

  logic                           on;
  logic                           stage_count_ready;
  logic [DEPTH-1:0]               stage_plane_known;
  logic                           command_slots;
  logic [NUM_PLANES-1:0]          pass_sequencer;
  logic [NUM_PLANES-1:0]          ring_follows_reference;
  logic [NUM_PLANES-1:0]          ring_accounts;
  logic [NUM_PLANES-1:0]          ring_publishes;
  logic                           tag_placed;
  logic [DEPTH-1:0]               tag_staged_fields;
  logic [DEPTH-1:0]               tag_staged_in_time;
  logic [COLUMNS-1:0]             tag_command_fields;
  logic                           tag_in_reference;
  logic                           beat_has_room;
  logic                           tag_written_once;
  logic                           tag_epoch_current;
  logic                           tag_written_in_time;
  logic [COLUMNS-1:0]             tag_write_fields;
  logic                           tag_in_own_ring;
  logic                           tag_not_overrun;
  logic [GROUPS-1:0]              group_held;

  assign on = i_rst_n && started_r;

  // Properties of the write side

  // Every beat that arrives finds room in the staging queue
  assign beat_has_room = !on || !i_beat_valid || 32'(i_state_count) < DEPTH || i_state_take;

  // The tagged beat is written at most once, and only if its plane was not
  // flushed (its layer neither started nor hit) since it was accepted
  assign tag_written_once = !on || tag_write == '0 || (tagged_r && !written_r && tag_write != '1);

  assign tag_epoch_current = !on || tag_write == '0 || (!flushed_r && !flush[tag_plane_r]);

  // Unless its plane is flushed, it is written within the bound
  assign tag_written_in_time = !on || !pending || 32'(tag_age_r) <= WRITE_BOUND;

  // It is written with its plane, address, data and burst fields
  for (genvar c = 0; c < COLUMNS; c++) begin : g_tag_write_fields
    assign tag_write_fields[c] = !on || !tag_write[c] ||
        (i_state_cmd_wplane[c] == tag_plane_r && {i_state_cmd_row[c], 1'(c)} == tag_addr_r &&
         i_state_cmd_wdata[c] == tag_data_r && i_state_cmd_wpublish[c] == tag_publish_r &&
         i_state_cmd_wburst[c] == tag_burst_r);
  end

  // at the next word of its plane's ring as loaded, inside the ring
  assign tag_in_own_ring = !on || tag_write == '0 ||
      (32'(tag_addr_r) == 32'(ring_base_r[tag_plane_r]) + 32'(tag_offset_r) &&
       tag_offset_r < ring_size_r[tag_plane_r] &&
       32'(ring_base_r[tag_plane_r]) + 32'(ring_size_r[tag_plane_r]) <= PBUF_WORDS);

  // and without overrun: fewer than a ring of its plane's earlier words are
  // unread, so the word it lands on, last used by the beat a ring earlier, has
  // been read
  assign tag_not_overrun = !on || tag_write == '0 ||
      $signed(tag_unread_r) < $signed(32'(ring_size_r[tag_plane_r]));

  // Lemmas for induction

  // The staging queue, the ready signal and the RAM command slots
  assign stage_count_ready = !on ||
      (32'(i_state_count) <= DEPTH && (!o_stage_ready || 32'(i_state_count) + 3 <= DEPTH) &&
       (!ready_1_r || 32'(i_state_count) + 2 <= DEPTH) &&
       (!ready_2_r || 32'(i_state_count) + 1 <= DEPTH));

  for (genvar i = 0; i < DEPTH; i++) begin : g_stage_plane_known
    assign stage_plane_known[i] = !on || !staged[i] || 32'(meta[i].plane) < NUM_PLANES;
  end

  // Each pass sequencer: idle unless its layer is rotated; it needs at least
  // a tile, and a tile judged ready is still published when the pass reads
  // or skips it, so a retire never exceeds the level; a skip retires and
  // then releases one tile, never in the cycle in which a read of the same
  // plane releases
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_pass_sequencer
    logic walking;

    assign walking = i_state_pass_state[p] == PASS_READ || i_state_pass_state[p] == PASS_SKIP;
    assign pass_sequencer[p] = !on ||
        (i_state_pass_state[p] <= PASS_DONE &&
         (i_state_pass_rotated[p] ||
          (i_state_pass_state[p] == PASS_IDLE && i_state_pass_release[p] == '0 &&
           !i_state_pass_ready[p])) &&
         (walking ? i_state_pass_need[p] >= FILL_W'(TILE_WORDS) :
          i_state_pass_need[p] == FILL_W'(TILE_WORDS)) &&
         (i_state_pass_state[p] != PASS_SKIP || i_state_pass_last[p]) &&
         (!i_state_pass_ready[p] || i_state_pass_acted[p] ||
          i_state_ring_level[p] >= i_state_pass_need[p]) &&
         (i_state_pass_release[p] == '0 || i_state_pass_release[p] == 3'(TILE_WORDS)) &&
         (!i_state_cmd_read || i_state_cmd_rplane != PLANE_W'(p) ||
          i_state_pass_release[p] == '0));
  end

  assign command_slots = !on ||
      (32'(i_state_rr) < NUM_PLANES && (i_state_cmd_wvalid == '0 || i_state_cmd_write) &&
       (!i_state_cmd_write || (i_state_wslot && !i_state_cmd_read)) &&
       (!i_state_cmd_read || (32'(i_state_cmd_rplane) < NUM_PLANES &&
        (i_state_cmd_rwords == 2'd1 || i_state_cmd_rwords == 2'd2))) &&
       (!i_state_cmd_wvalid[0] || 32'(i_state_cmd_wplane[0]) < NUM_PLANES) &&
       (!i_state_cmd_wvalid[1] || 32'(i_state_cmd_wplane[1]) < NUM_PLANES));

  // Each ring follows the reference: the ring as loaded, the write pointer,
  // and the reserved space as words not yet arrived, not yet published,
  // readable and being read; each plane's unpublished words are the beats
  // of its arriving burst and the bursts of its last beats not yet written
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_ring
    assign ring_follows_reference[p] = !on ||
        (i_state_ring_base[p] == ring_base_r[p] && i_state_ring_size[p] == ring_size_r[p] &&
         i_state_ring_wr[p] == write_offset_r[p] &&
         (ring_size_r[p] == '0 ? write_offset_r[p] == '0 : write_offset_r[p] < ring_size_r[p]) &&
         (!ring_ok_r[p] || 32'(ring_base_r[p]) + 32'(ring_size_r[p]) <= PBUF_WORDS) &&
         (i_state_ring_used[p] == '0 || ring_ok_r[p]));

    assign ring_accounts[p] = !on ||
        (ACC_W'(i_state_ring_used[p]) + ACC_W'(i_state_ring_free[p]) == ACC_W'(ring_size_r[p]) &&
         ACC_W'(i_state_ring_used[p]) == ACC_W'(unarrived_r[p]) + ACC_W'(unpublished_r[p]) +
         ACC_W'(i_state_ring_level[p]) + ACC_W'(inflight[p]));

    assign ring_publishes[p] = !on || unpublished_r[p] == FILL_W'(to_publish[p]);
  end

  // The tag has one place, with its fields, as long as it is pending
  assign tag_placed = !on ||
      ((tagged_r || (tag_places == '0 && !written_r && !flushed_r)) &&
       (!written_r || tag_places == '0) && (tag_places & (tag_places - 1'b1)) == '0 &&
       (!pending || tag_places != '0));

  for (genvar i = 0; i < DEPTH; i++) begin : g_tag_staged
    assign tag_staged_fields[i] = !on || !stage_tag[i] ||
        (meta[i].plane == tag_plane_r && meta[i].addr == tag_addr_r &&
         meta[i].publish == tag_publish_r && meta[i].burst == tag_burst_r &&
         meta[i].dead == flushed_r && i_state_data[i] == tag_data_r);

    // Each take brings it closer to the head
    assign tag_staged_in_time[i] = !on || !stage_tag[i] || flushed_r ||
        (tag_takes_r <= DEPTH - 1 - i && tag_age_r + 32'(i_state_wslot) <= 2 * tag_takes_r + 2);
  end

  for (genvar c = 0; c < COLUMNS; c++) begin : g_tag_command
    assign tag_command_fields[c] = !on || !cmd_tag[c] ||
        (i_state_cmd_wplane[c] == tag_plane_r && {i_state_cmd_row[c], 1'(c)} == tag_addr_r &&
         i_state_cmd_wdata[c] == tag_data_r && i_state_cmd_wpublish[c] == tag_publish_r &&
         i_state_cmd_wburst[c] == tag_burst_r && !flushed_r && tag_takes_r <= DEPTH &&
         tag_age_r <= 2 * tag_takes_r + 1);
  end

  // Its place in its ring and among its plane's unread words
  assign tag_in_reference = !on || !pending ||
      (ring_ok_r[tag_plane_r] && 32'(tag_plane_r) < NUM_PLANES &&
       32'(tag_addr_r) == 32'(ring_base_r[tag_plane_r]) + 32'(tag_offset_r) &&
       tag_offset_r < ring_size_r[tag_plane_r] &&
       tag_unread_r + tag_after_r + 1 == plane_unread && tag_after_r <= tag_age_r);

  // Each group as a whole
  assign group_held[QUEUE] = stage_count_ready && (&stage_plane_known) && command_slots &&
      (&ring_follows_reference) && (&pass_sequencer);
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_ring_held
    assign group_held[RING+p] = ring_accounts[p];
    assign group_held[PUBLISHES+p] = ring_publishes[p];
  end
  assign group_held[TAG] = tag_placed && (&tag_staged_fields) && (&tag_staged_in_time) &&
      (&tag_command_fields) && tag_in_reference;
  assign group_held[PROPS] = beat_has_room && tag_written_once && tag_epoch_current &&
      tag_written_in_time && (&tag_write_fields) && tag_in_own_ring && tag_not_overrun;

  // A run assumes that the groups it does not check held in every earlier
  // cycle. The runs together prove every group by induction over the cycles:
  // in the first cycle where any group fails, all held before, so the run
  // that checks that group would have found the failure.
  logic [GROUPS-1:0] held_before_r = '1;

  always_ff @(posedge i_clk) begin
    held_before_r <= group_held;
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (!CHECK[g]) begin
        assume (held_before_r[g]);
      end
    end
  end

  // Checked groups
  if (CHECK[QUEUE]) begin : g_check_queue
    queue_ok :
    assert property (@(posedge i_clk) stage_count_ready && (&stage_plane_known) && command_slots);

    rings_follow_ok :
    assert property (@(posedge i_clk) &ring_follows_reference);

    pass_sequencers_ok :
    assert property (@(posedge i_clk) &pass_sequencer);
  end

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_check_plane
    if (CHECK[RING+p]) begin : g_ring
      ring_accounts_ok :
      assert property (@(posedge i_clk) ring_accounts[p]);
    end

    if (CHECK[PUBLISHES+p]) begin : g_publishes
      ring_publishes_ok :
      assert property (@(posedge i_clk) ring_publishes[p]);
    end
  end

  if (CHECK[TAG]) begin : g_check_tag
    tag_placed_ok :
    assert property (@(posedge i_clk) tag_placed);

    tag_staged_ok :
    assert property (@(posedge i_clk) (&tag_staged_fields) && (&tag_staged_in_time));

    tag_command_ok :
    assert property (@(posedge i_clk) &tag_command_fields);

    tag_in_reference_ok :
    assert property (@(posedge i_clk) tag_in_reference);
  end

  if (CHECK[PROPS]) begin : g_check_props
    beat_has_room_ok :
    assert property (@(posedge i_clk) beat_has_room);

    tag_written_once_ok :
    assert property (@(posedge i_clk) tag_written_once);

    tag_epoch_current_ok :
    assert property (@(posedge i_clk) tag_epoch_current);

    tag_written_in_time_ok :
    assert property (@(posedge i_clk) tag_written_in_time);

    tag_write_fields_ok :
    assert property (@(posedge i_clk) &tag_write_fields);

    tag_in_own_ring_ok :
    assert property (@(posedge i_clk) tag_in_own_ring);

    tag_not_overrun_ok :
    assert property (@(posedge i_clk) tag_not_overrun);
  end

  // The tagged beat's ways: written alone, with a partner, over earlier
  // unread words, as a burst's last beat, dropped by a flush, of a rotated
  // plane, and of an unrotated plane after a rotated plane's write; and a
  // strip read by a first pass and released by its last, also for a strip
  // of WALK_MAX tiles (a whole strip walk at the size of the passes' proof)
  if (COVER != 0) begin : g_cover
    localparam int unsigned WALK_MAX = 3;

    logic [NUM_PLANES-1:0]      kept_r;
    logic [NUM_PLANES-1:0][2:0] kept_tiles_r;
    logic [NUM_PLANES-1:0][2:0] released_tiles_r;
    logic [NUM_PLANES-1:0][2:0] walk_tiles_r;
    logic                       rotated_written_r;
    logic [COLUMNS-1:0]         rotated_write;
    logic                       rotated_read;

    // Take walks by the checker's rules, of at most WALK_MAX strips of
    // WALK_MAX tiles as in the passes' proof, so that every covered frame is
    // one that the checker accepts
    always_comb begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (i_rst_n && i_layer_start[l]) begin
          assume (i_layer_cfg[l].rotation != ROT_180);
          if (i_layer_cfg[l].rotation != ROT_NONE) begin
            for (int c = 0; c < 2; c++) begin
              assume (i_layer_cfg[l].walk[c].strips != '0 &&
                      32'(i_layer_cfg[l].walk[c].strips) <= WALK_MAX);
              assume (i_layer_cfg[l].walk[c].tiles != '0 &&
                      32'(i_layer_cfg[l].walk[c].tiles) <= WALK_MAX);
              assume (i_layer_cfg[l].walk[c].lines != '0 &&
                      32'(i_layer_cfg[l].walk[c].lines) <=
                      2 * 32'(i_layer_cfg[l].walk[c].strips));
              assume ((32'(i_layer_cfg[l].walk[c].line_first) +
                       32'(i_layer_cfg[l].walk[c].lines) + 1) / 2 ==
                      32'(i_layer_cfg[l].walk[c].strips));
              assume (i_layer_cfg[l].walk[c].tiles != 16'd1 ||
                      32'(i_layer_cfg[l].walk[c].head) < AXI_BEAT_BYTES ||
                      32'(i_layer_cfg[l].walk[c].tail) < AXI_BEAT_BYTES);
            end
          end
        end
      end
    end

    for (genvar c = 0; c < COLUMNS; c++) begin : g_rotated_write
      assign rotated_write[c] = i_state_write_live[c] &&
          i_state_pass_rotated[i_state_cmd_wplane[c]];
    end

    assign rotated_read = i_state_cmd_read && !flush[i_state_cmd_rplane] &&
        i_state_pass_rotated[i_state_cmd_rplane];

    // Count the tiles that each rotated plane read without and with release
    always_ff @(posedge i_clk) begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (load[p]) begin
          walk_tiles_r[p] <= 3'(i_layer_cfg[PLANE_LAYER[p]].walk[PLANE_CHROMA[p]].tiles);
        end
      end
      if (!i_rst_n) begin
        kept_r <= '0;
        kept_tiles_r <= '0;
        released_tiles_r <= '0;
        rotated_written_r <= 1'b0;
      end else begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          if (flush[p]) begin
            kept_r[p] <= 1'b0;
            kept_tiles_r[p] <= '0;
            released_tiles_r[p] <= '0;
          end else if (rotated_read && i_state_cmd_rplane == PLANE_W'(p)) begin
            if (i_state_cmd_rrelease == '0) begin
              kept_r[p] <= 1'b1;
              kept_tiles_r[p] <= kept_tiles_r[p] + 1'b1;
            end else begin
              released_tiles_r[p] <= released_tiles_r[p] + 1'b1;
            end
          end
        end
        if (rotated_write != '0) begin
          rotated_written_r <= 1'b1;
        end
      end
    end

    if (COVER == 1) begin : g_ways
      tag_written :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0);

      tag_written_with_partner :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0 && i_state_write_live == '1);

      tag_written_behind_unread :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0 && $signed(tag_unread_r) > 1);

      tag_written_publishing :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0 && tag_publish_r &&
          tag_burst_r == 3'd2);

      tag_dropped :
      cover property (@(posedge i_clk) i_rst_n && tagged_r && flushed_r && tag_places == '0);

      tag_written_rotated :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0 &&
          i_state_pass_rotated[tag_plane_r]);

      tag_written_beside_rotated :
      cover property (@(posedge i_clk) i_rst_n && tag_write != '0 &&
          !i_state_pass_rotated[tag_plane_r] && rotated_written_r);

      strip_released_by_last_pass :
      cover property (@(posedge i_clk) i_rst_n && rotated_read && kept_r[i_state_cmd_rplane] &&
          i_state_cmd_rrelease != '0);
    end

    if (COVER == 2) begin : g_walk
      strip_walked :
      cover property (@(posedge i_clk) i_rst_n && rotated_read && i_state_cmd_rrelease != '0 &&
          32'(walk_tiles_r[i_state_cmd_rplane]) == WALK_MAX &&
          32'(kept_tiles_r[i_state_cmd_rplane]) == WALK_MAX &&
          32'(released_tiles_r[i_state_cmd_rplane]) == WALK_MAX - 1);
    end
  end

endmodule
