// Pixel buffer: rings, staging queue, RAM slots and push ports

module mdp_pbuf
  import mdp_pkg::*;
#(
    // Beats the staging queue holds; the formal proof runs with 4
    parameter int unsigned STAGE_DEPTH = 8,
    // Words of the RAM, fewer only in the layout configuration
    parameter int unsigned WORDS = PBUF_WORDS,
    localparam int unsigned PLANE_W = $clog2(NUM_PLANES),
    localparam int unsigned FREE_W = $clog2(PBUF_WORDS + 1)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input layer_cfg_t [NUM_LAYERS-1:0] i_layer_cfg,
    input logic       [NUM_LAYERS-1:0] i_layer_start,
    input logic       [NUM_LAYERS-1:0] i_layer_hit,
    input logic       [NUM_LAYERS-1:0] i_layer_field,

    // Fetch: plane state
    input  logic [NUM_PLANES-1:0]             i_plane_active,
    output logic [NUM_PLANES-1:0]             o_plane_request,
    output logic [NUM_PLANES-1:0]             o_plane_urgent,
    output logic [NUM_PLANES-1:0][FREE_W-1:0] o_plane_free,
    output logic                              o_stage_ready,

    // Fetch: reservations and beats
    input logic                  i_issue_valid,
    input logic [   PLANE_W-1:0] i_issue_plane,
    input logic [           2:0] i_issue_beats,
    input logic                  i_beat_valid,
    input logic [   PLANE_W-1:0] i_beat_plane,
    input logic [AXI_DATA_W-1:0] i_beat_data,
    input logic                  i_beat_publish,
    input logic [           2:0] i_beat_burst,

    // Push ports of the layers
    output logic [      NUM_PLANES-1:0]                 o_pb_valid,
    output logic [PBUF_GRANT_WORDS-1:0]                 o_pb_wvalid,
    output logic [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] o_pb_data,
    input  logic [      NUM_PLANES-1:0]                 i_pb_room,

    // Status
    output logic [NUM_PLANES-1:0] o_starved,
    output logic                  o_urgent
);

  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned COLUMNS = 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned ROW_W = ADDR_W - 1;
  localparam int unsigned LAYER_W = $clog2(NUM_LAYERS);
  localparam int unsigned FILL_W = $clog2(WORDS + 1);

  // Beats already past the R handshake can still arrive after RREADY drops:
  // one in the fetch's R register and one in its output register
  localparam int unsigned STAGE_MARGIN = 3;

  localparam logic [NUM_PLANES-1:0][LAYER_W-1:0] PLANE_LAYER = {
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_G1),
    LAYER_W'(LAYER_G0)
  };
  localparam logic [NUM_PLANES-1:0] PLANE_CHROMA = 6'b101000;

  // Element sizes of a 90-degree pass, as the pass sequencer codes them; 0 is none
  localparam logic [1:0] REVERSE_1 = 2'd1;
  localparam logic [1:0] REVERSE_2 = 2'd2;
  localparam logic [1:0] REVERSE_4 = 2'd3;

  logic [   NUM_PLANES-1:0]                 flush;
  logic [   NUM_PLANES-1:0]                 load;

  // Ring tables
  logic [   NUM_PLANES-1:0][           2:0] reserve;
  logic [   NUM_PLANES-1:0]                 push_plane;
  logic [   NUM_PLANES-1:0][           3:0] publish;
  logic [   NUM_PLANES-1:0][           1:0] grant;
  logic [   NUM_PLANES-1:0][           2:0] release_words;
  logic [   NUM_PLANES-1:0][    ADDR_W-1:0] ring_base;
  logic [   NUM_PLANES-1:0][    FILL_W-1:0] ring_size;
  logic [   NUM_PLANES-1:0][    ADDR_W-1:0] write_addr;
  logic [   NUM_PLANES-1:0][    ADDR_W-1:0] read_addr0;
  logic [   NUM_PLANES-1:0][    ADDR_W-1:0] read_addr1;
  logic [   NUM_PLANES-1:0][    FILL_W-1:0] level;
  logic [   NUM_PLANES-1:0][    FILL_W-1:0] free;
  logic [   NUM_PLANES-1:0]                 pending;

  // Passes of rotated planes
  logic [   NUM_PLANES-1:0]                 rotated;
  logic [   NUM_PLANES-1:0]                 pass_pick;
  logic [   NUM_PLANES-1:0]                 pass_ready;
  logic [   NUM_PLANES-1:0][    ADDR_W-1:0] pass_addr;
  logic [   NUM_PLANES-1:0][           1:0] pass_words;
  logic [   NUM_PLANES-1:0]                 pass_first;
  logic [   NUM_PLANES-1:0][           1:0] pass_reverse;
  logic [   NUM_PLANES-1:0][           2:0] pass_retire;
  logic [   NUM_PLANES-1:0][           2:0] pass_release;
  logic [   NUM_PLANES-1:0]                 pass_waiting;

  // Staging queue
  logic                                     stage_push;
  logic                                     stage_take;
  logic [STAGE_COUNT_W-1:0]                 stage_count;
  logic [STAGE_COUNT_W-1:0]                 stage_count_next;
  logic                                     head_valid;
  logic                                     head_live;
  logic [      PLANE_W-1:0]                 head_plane;
  logic [       ADDR_W-1:0]                 head_addr;
  logic [   AXI_DATA_W-1:0]                 head_data;
  logic                                     head_publish;
  logic [              2:0]                 head_burst;
  logic                                     pair_valid;
  logic                                     pair_live;
  logic [      PLANE_W-1:0]                 pair_plane;
  logic [       ADDR_W-1:0]                 pair_addr;
  logic [   AXI_DATA_W-1:0]                 pair_data;
  logic                                     pair_publish;
  logic [              2:0]                 pair_burst;

  // Slot decision and RAM command
  logic                                     wslot_r;
  logic                                     write_next;
  logic [   NUM_PLANES-1:0]                 busy;
  logic [   NUM_PLANES-1:0]                 readable;
  logic                                     pick_valid;
  logic [      PLANE_W-1:0]                 pick;
  logic [      PLANE_W-1:0]                 rr_r;
  logic [   NUM_PLANES-1:0][           1:0] plane_words;
  logic [   NUM_PLANES-1:0]                 plane_first;
  logic [   NUM_PLANES-1:0][     ROW_W-1:0] plane_row0;
  logic [   NUM_PLANES-1:0][     ROW_W-1:0] plane_row1;
  logic                                     cmd_write_r;
  logic [      COLUMNS-1:0]                 cmd_wvalid_r;
  logic [      COLUMNS-1:0][   PLANE_W-1:0] cmd_wplane_r;
  logic [      COLUMNS-1:0][     ROW_W-1:0] cmd_row_r;
  logic [      COLUMNS-1:0][AXI_DATA_W-1:0] cmd_wdata_r;
  logic [      COLUMNS-1:0]                 cmd_wpublish_r;
  logic [      COLUMNS-1:0][           2:0] cmd_wburst_r;
  logic                                     cmd_read_r;
  logic [      PLANE_W-1:0]                 cmd_rplane_r;
  logic [              1:0]                 cmd_rwords_r;
  logic                                     cmd_rfirst_r;
  logic [              2:0]                 cmd_rrelease_r;
  logic [              1:0]                 cmd_rreverse_r;
  logic [      COLUMNS-1:0]                 ram_en;
  logic [      COLUMNS-1:0]                 ram_we;
  logic [      COLUMNS-1:0][AXI_DATA_W-1:0] ram_rdata;
  logic [      COLUMNS-1:0]                 write_live;
  logic                                     read_live;

  // Read pipeline
  logic                                     data_valid_r;
  logic [      PLANE_W-1:0]                 data_plane_r;
  logic [              1:0]                 data_words_r;
  logic                                     data_first_r;
  logic [              1:0]                 data_reverse_r;
  logic                                     out_valid_r;
  logic [      PLANE_W-1:0]                 out_plane_r;
  logic [              1:0]                 out_words_r;

  // Flush a layer's planes at its start and at a hit, load rings at start
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    assign flush[p] = i_layer_start[PLANE_LAYER[p]] || i_layer_hit[PLANE_LAYER[p]];
    assign load[p] = i_layer_start[PLANE_LAYER[p]];
    assign reserve[p] = (i_issue_valid && (i_issue_plane == PLANE_W'(p))) ? i_issue_beats : '0;
    assign push_plane[p] = stage_push && (i_beat_plane == PLANE_W'(p));

    mdp_pbuf_ring #(
        .WORDS(WORDS)
    ) u_ring (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]]),
        .i_load      (load[p]),
        .i_flush     (flush[p]),
        .i_active    (i_plane_active[p]),
        .i_reserve   (reserve[p]),
        .i_push      (push_plane[p]),
        .i_publish   (publish[p]),
        .i_grant     (grant[p]),
        .i_retire    (pass_retire[p]),
        .i_release   (release_words[p]),
        .o_base      (ring_base[p]),
        .o_size      (ring_size[p]),
        .o_write_addr(write_addr[p]),
        .o_read_addr0(read_addr0[p]),
        .o_read_addr1(read_addr1[p]),
        .o_level     (level[p]),
        .o_free      (free[p]),
        .o_request   (o_plane_request[p]),
        .o_urgent    (o_plane_urgent[p]),
        .o_pending   (pending[p])
    );

    assign o_plane_free[p] = FREE_W'(free[p]);
    assign pass_pick[p] = pick_valid && (pick == PLANE_W'(p)) && rotated[p];

    mdp_pbuf_pass #(
        .CHROMA(PLANE_CHROMA[p]),
        .ADDR_W(ADDR_W),
        .FILL_W(FILL_W)
    ) u_pass (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_rotation   (i_layer_cfg[PLANE_LAYER[p]].rotation),
        .i_fmt        (i_layer_cfg[PLANE_LAYER[p]].fmt),
        .i_field_fetch(i_layer_cfg[PLANE_LAYER[p]].field_fetch),
        .i_walk       (i_layer_cfg[PLANE_LAYER[p]].walk[PLANE_CHROMA[p]]),
        .i_field      (i_layer_field[PLANE_LAYER[p]]),
        .i_load       (load[p]),
        .i_flush      (flush[p]),
        .i_base       (ring_base[p]),
        .i_size       (ring_size[p]),
        .i_level      (level[p]),
        .i_pick       (pass_pick[p]),
        .o_rotated    (rotated[p]),
        .o_ready      (pass_ready[p]),
        .o_addr       (pass_addr[p]),
        .o_words      (pass_words[p]),
        .o_first      (pass_first[p]),
        .o_reverse    (pass_reverse[p]),
        .o_retire     (pass_retire[p]),
        .o_release    (pass_release[p]),
        .o_waiting    (pass_waiting[p])
    );
  end

  // Stage returning beats at their plane's write pointer
  assign stage_push = i_beat_valid && !flush[i_beat_plane];

  mdp_pbuf_stage #(
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_stage (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (stage_push),
      .i_plane       (i_beat_plane),
      .i_addr        (write_addr[i_beat_plane]),
      .i_data        (i_beat_data),
      .i_publish     (i_beat_publish),
      .i_burst       (i_beat_burst),
      .i_flush       (flush),
      .i_take        (stage_take),
      .o_count       (stage_count),
      .o_count_next  (stage_count_next),
      .o_head_valid  (head_valid),
      .o_head_live   (head_live),
      .o_head_plane  (head_plane),
      .o_head_addr   (head_addr),
      .o_head_data   (head_data),
      .o_head_publish(head_publish),
      .o_head_burst  (head_burst),
      .o_pair_valid  (pair_valid),
      .o_pair_live   (pair_live),
      .o_pair_plane  (pair_plane),
      .o_pair_addr   (pair_addr),
      .o_pair_data   (pair_data),
      .o_pair_publish(pair_publish),
      .o_pair_burst  (pair_burst)
  );

  // Decide the next slot: write staged beats in a write slot, else read
  assign write_next = !wslot_r && head_valid;
  assign stage_take = write_next;

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      busy[p] = (cmd_read_r && (cmd_rplane_r == PLANE_W'(p))) ||
          (data_valid_r && (data_plane_r == PLANE_W'(p))) ||
          (out_valid_r && (out_plane_r == PLANE_W'(p)));
      readable[p] = (rotated[p] ? pass_ready[p] : (level[p] != '0)) && i_pb_room[p] &&
          !busy[p] && !flush[p];
    end
  end

  // Form each plane's read: a pass reads both words of a tile column in one row
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (rotated[p]) begin
        plane_words[p] = pass_words[p];
        plane_first[p] = pass_first[p];
        plane_row0[p]  = pass_addr[p][ADDR_W-1:1];
        plane_row1[p]  = pass_addr[p][ADDR_W-1:1];
      end else begin
        plane_words[p] = (level[p] >= FILL_W'(PBUF_GRANT_WORDS)) ? 2'd2 : 2'd1;
        plane_first[p] = read_addr0[p][0];
        plane_row0[p]  = read_addr0[p][0] ? read_addr1[p][ADDR_W-1:1] : read_addr0[p][ADDR_W-1:1];
        plane_row1[p]  = read_addr0[p][0] ? read_addr0[p][ADDR_W-1:1] : read_addr1[p][ADDR_W-1:1];
      end
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int i = NUM_PLANES - 1; i >= 0; i--) begin
      logic [PLANE_W:0] index;
      index = {1'b0, rr_r} + (PLANE_W + 1)'(i);
      if (index >= (PLANE_W + 1)'(NUM_PLANES)) begin
        index = index - (PLANE_W + 1)'(NUM_PLANES);
      end
      if (!write_next && readable[index[PLANE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick = index[PLANE_W-1:0];
      end
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      grant[p] = (pick_valid && (pick == PLANE_W'(p)) && !rotated[p]) ? plane_words[p] : 2'd0;
    end
  end

  // Register the RAM command of the next slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wslot_r <= 1'b0;
      rr_r <= '0;
      cmd_write_r <= 1'b0;
      cmd_wvalid_r <= '0;
      cmd_read_r <= 1'b0;
    end else begin
      wslot_r <= !wslot_r;
      cmd_write_r <= write_next;
      cmd_wvalid_r <= '0;
      if (write_next) begin
        cmd_wvalid_r[head_addr[0]] <= head_live && !flush[head_plane];
        if (pair_valid) begin
          cmd_wvalid_r[pair_addr[0]] <= pair_live && !flush[pair_plane];
        end
      end
      cmd_read_r <= pick_valid;
      if (pick_valid) begin
        rr_r <= (pick == PLANE_W'(NUM_PLANES - 1)) ? '0 : pick + 1'b1;
      end
    end
    if (write_next) begin
      cmd_wplane_r[head_addr[0]] <= head_plane;
      cmd_row_r[head_addr[0]] <= head_addr[ADDR_W-1:1];
      cmd_wdata_r[head_addr[0]] <= head_data;
      cmd_wpublish_r[head_addr[0]] <= head_publish;
      cmd_wburst_r[head_addr[0]] <= head_burst;
      if (pair_valid) begin
        cmd_wplane_r[pair_addr[0]] <= pair_plane;
        cmd_row_r[pair_addr[0]] <= pair_addr[ADDR_W-1:1];
        cmd_wdata_r[pair_addr[0]] <= pair_data;
        cmd_wpublish_r[pair_addr[0]] <= pair_publish;
        cmd_wburst_r[pair_addr[0]] <= pair_burst;
      end
    end else if (pick_valid) begin
      cmd_rplane_r   <= pick;
      cmd_rwords_r   <= plane_words[pick];
      cmd_rfirst_r   <= plane_first[pick];
      cmd_rrelease_r <= pass_retire[pick];
      cmd_rreverse_r <= pass_reverse[pick];
      cmd_row_r[0]   <= plane_row0[pick];
      cmd_row_r[1]   <= plane_row1[pick];
    end
  end

  // Drive the RAM; a flush in this cycle cancels the slot's beats of that plane
  always_comb begin
    read_live = i_rst_n && cmd_read_r && !flush[cmd_rplane_r];
    for (int c = 0; c < COLUMNS; c++) begin
      write_live[c] = i_rst_n && cmd_write_r && cmd_wvalid_r[c] && !flush[cmd_wplane_r[c]];
      ram_we[c] = write_live[c];
      ram_en[c] = write_live[c] ||
          (read_live && ((cmd_rfirst_r == c[0]) || (cmd_rwords_r == 2'd2)));
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      publish[p] = '0;
      release_words[p] = '0;
      for (int c = 0; c < COLUMNS; c++) begin
        if (write_live[c] && cmd_wpublish_r[c] && (cmd_wplane_r[c] == PLANE_W'(p))) begin
          publish[p] = publish[p] + 4'(cmd_wburst_r[c]);
        end
      end
      // A pass releases only in the strip's last needed pass, and a skipped
      // strip releases without a read
      if (read_live && (cmd_rplane_r == PLANE_W'(p))) begin
        release_words[p] = rotated[p] ? cmd_rrelease_r : 3'(cmd_rwords_r);
      end
      release_words[p] = release_words[p] | pass_release[p];
    end
  end

  mdp_pbuf_ram #(
      .WORDS(WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_row  (cmd_row_r),
      .i_wdata(cmd_wdata_r),
      .o_rdata(ram_rdata)
  );

  // Carry reads to the push port, dropping planes flushed on the way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      data_valid_r <= read_live;
      out_valid_r  <= data_valid_r && !flush[data_plane_r];
    end
    if (read_live) begin
      data_plane_r   <= cmd_rplane_r;
      data_words_r   <= cmd_rwords_r;
      data_first_r   <= cmd_rfirst_r;
      data_reverse_r <= cmd_rreverse_r;
    end
    if (data_valid_r) begin
      out_plane_r  <= data_plane_r;
      out_words_r  <= data_words_r;
      o_pb_data[0] <= reverse(ram_rdata[data_first_r], data_reverse_r);
      o_pb_data[1] <= reverse(ram_rdata[!data_first_r], data_reverse_r);
    end
  end

  // Reverse the order of the elements of a word for a 90-degree pass
  // The element size is a registered code (the pass sequencer's: none, or
  // elements of one, two or four bytes), so this is one 4:1 mux per bit
  // between the RAM and the push register.
  function automatic logic [AXI_DATA_W-1:0] reverse(input logic [AXI_DATA_W-1:0] word,
                                                    input logic [1:0] code);
    localparam int unsigned BYTES = AXI_BEAT_BYTES;
    logic [AXI_DATA_W-1:0] result;
    result = word;
    for (int i = 0; i < BYTES; i++) begin
      unique case (code)
        REVERSE_1: result[8*i+:8] = word[8*(BYTES-1-i)+:8];
        REVERSE_2: result[8*i+:8] = word[8*((BYTES/2-1-i/2)*2+i%2)+:8];
        REVERSE_4: result[8*i+:8] = word[8*((BYTES/4-1-i/4)*4+i%4)+:8];
        default:   ;
      endcase
    end
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      o_pb_valid[p] = out_valid_r && (out_plane_r == PLANE_W'(p)) && !flush[p];
    end
    o_pb_wvalid = {out_valid_r && (out_words_r == 2'd2), out_valid_r};
  end

  // Throttle read data and report status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stage_ready <= 1'b0;
      o_starved <= '0;
      o_urgent <= 1'b0;
    end else begin
      o_stage_ready <= 32'(stage_count_next) + STAGE_MARGIN <= STAGE_DEPTH;
      for (int p = 0; p < NUM_PLANES; p++) begin
        // Keep a plane fed while a grant of it is on its way to the push port,
        // since the layer's room counts those words only once they are pushed
        o_starved[p] <= i_pb_room[p] && (rotated[p] ? pass_waiting[p] : (level[p] == '0)) &&
            pending[p] && !flush[p] && !busy[p];
      end
      o_urgent <= |o_plane_urgent;
    end
  end

  push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pb_valid & ~i_pb_room) == '0);

  push_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pb_valid));

  for (genvar c = 0; c < COLUMNS; c++) begin : g_check
    row_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_en[c] |-> 32'(cmd_row_r[c]) < WORDS / COLUMNS);
  end

  pass_release_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live |-> pass_release[cmd_rplane_r] == '0);

  write_in_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_write_r |-> wslot_r && !cmd_read_r);

  stage_push_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> 32'(stage_count) < STAGE_DEPTH || stage_take);

`ifndef SYNTHESIS
  // Keep each plane's ring as loaded, in words
  localparam int unsigned SEG_WORDS = PBUF_SEG_BYTES / AXI_BEAT_BYTES;

  logic [NUM_PLANES-1:0][31:0] ring_first_r;
  logic [NUM_PLANES-1:0][31:0] ring_end_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (load[p]) begin
        ring_first_r[p] <= 32'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].base) * SEG_WORDS;
        ring_end_r[p] <= (32'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].base) +
                          32'(i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].size)) * SEG_WORDS;
      end
    end
  end

  // Every beat written lands inside its own plane's ring
  for (genvar c = 0; c < COLUMNS; c++) begin : g_ring_check
    logic [31:0] word;

    assign word = 32'({cmd_row_r[c], 1'(c)});

    write_in_own_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_live[c] |-> word >= ring_first_r[cmd_wplane_r[c]] &&
        word < ring_end_r[cmd_wplane_r[c]]);
  end

  // The write side as the formal proof pbuf states it (see the test plan, section Formal proofs).
  // Count each plane's words accepted since its flush and not yet read, and
  // the ring offset of its next beat; a flushed plane stays quiet until it
  // accepts a beat again.
  localparam int unsigned WRITE_BOUND = 2 * STAGE_DEPTH + 1;

  logic [NUM_PLANES-1:0][31:0] unread_r;
  logic [NUM_PLANES-1:0][31:0] offset_r;
  logic [NUM_PLANES-1:0]       quiet_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (!i_rst_n || flush[p]) begin
        unread_r[p] <= '0;
        offset_r[p] <= '0;
      end else begin
        unread_r[p] <= unread_r[p] + 32'(push_plane[p]) - 32'(release_words[p]);
        if (push_plane[p]) begin
          offset_r[p] <= (offset_r[p] + 1 == ring_end_r[p] - ring_first_r[p]) ? '0 :
              offset_r[p] + 1;
        end
      end
      if (!i_rst_n || flush[p]) begin
        quiet_r[p] <= 1'b1;
      end else if (push_plane[p]) begin
        quiet_r[p] <= 1'b0;
      end
    end
  end

  // Every accepted beat lands at the next word of its plane's ring
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_next_word
    beat_at_next_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_plane[p] |-> 32'(write_addr[p]) == ring_first_r[p] + offset_r[p]);
  end

  // A beat of a flushed plane, dropped with its burst's epoch, is never
  // written: the plane writes nothing until it accepts a new beat
  for (genvar c = 0; c < COLUMNS; c++) begin : g_quiet_check
    flushed_plane_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_live[c] |-> !quiet_r[cmd_wplane_r[c]]);
  end

  // Follow one accepted beat at a time, known by its plane and address,
  // until its plane is flushed or the write bound has passed
  logic                  track_r;
  logic                  track_written_r;
  logic [   PLANE_W-1:0] track_plane_r;
  logic [    ADDR_W-1:0] track_addr_r;
  logic [AXI_DATA_W-1:0] track_data_r;
  logic                  track_publish_r;
  logic [           2:0] track_burst_r;
  logic [          31:0] track_unread_r;
  logic [          31:0] track_age_r;
  logic [   COLUMNS-1:0] track_write;

  for (genvar c = 0; c < COLUMNS; c++) begin : g_track_write
    assign track_write[c] = track_r && write_live[c] && cmd_wplane_r[c] == track_plane_r &&
        {cmd_row_r[c], 1'(c)} == track_addr_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (track_r) begin
      if (flush[track_plane_r] || track_age_r == WRITE_BOUND) begin
        track_r <= 1'b0;
      end
      if (track_write != '0) begin
        track_written_r <= 1'b1;
      end
      track_unread_r <= track_unread_r - 32'(release_words[track_plane_r]);
      track_age_r <= track_age_r + 1;
    end else if (stage_push) begin
      track_r <= 1'b1;
      track_written_r <= 1'b0;
      track_plane_r <= i_beat_plane;
      track_addr_r <= write_addr[i_beat_plane];
      track_data_r <= i_beat_data;
      track_publish_r <= i_beat_publish;
      track_burst_r <= i_beat_burst;
      track_unread_r <= unread_r[i_beat_plane] - 32'(release_words[i_beat_plane]);
      track_age_r <= 1;
    end
  end

  // It is written once, within the bound unless its plane is flushed
  tracked_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r && track_written_r |-> track_write == '0);

  tracked_written_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r && track_age_r == WRITE_BOUND && !flush[track_plane_r] |->
      track_written_r || track_write != '0);

  // with its data and burst fields, and with fewer than a ring of its plane's
  // earlier words unread, so the word it lands on has been read (no overrun)
  for (genvar c = 0; c < COLUMNS; c++) begin : g_track_check
    tracked_write_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_write[c] |-> cmd_wdata_r[c] == track_data_r &&
        cmd_wpublish_r[c] == track_publish_r && cmd_wburst_r[c] == track_burst_r);

    tracked_not_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_write[c] |-> $signed(track_unread_r) <
        $signed(ring_end_r[track_plane_r] - ring_first_r[track_plane_r]));
  end
`endif

endmodule
