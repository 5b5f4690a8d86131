// Commit engine, frame starts and table copy tracking

module mdp_regs_commit
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_go_write,
    input  logic       [ NUM_OWNERS-1:0]                 i_go_bits,
    input  logic                                         i_ready,
    input  logic       [ NUM_OWNERS-1:0]                 i_good,
    input  logic       [ NUM_OWNERS-1:0][    RULE_W-1:0] i_cause,
    input  logic       [ NUM_OWNERS-1:0][NUM_LAYERS-1:0] i_layers,
    input  logic       [NUM_OUTPUTS-1:0]                 i_commit_evt,
    input  logic       [NUM_OUTPUTS-1:0]                 i_field_evt,
    input  logic       [NUM_OUTPUTS-1:0]                 i_out_enable,
    input  logic       [NUM_OUTPUTS-1:0]                 i_port_running,
    input  logic                                         i_wb_busy,
    input  layer_cfg_t [ NUM_LAYERS-1:0]                 i_layer_shadow,
    input  layer_cfg_t [ NUM_LAYERS-1:0]                 i_layer_active,
    input  logic       [ NUM_LAYERS-1:0]                 i_layer_change,
    input  logic                                         i_wb_start,
    input  logic       [ NUM_TABLES-1:0]                 i_table_write,
    input  logic       [ NUM_TABLES-1:0]                 i_table_busy,
    output logic       [ NUM_OWNERS-1:0]                 o_commit,
    output logic       [ NUM_OWNERS-1:0]                 o_reject,
    output logic       [ NUM_OWNERS-1:0]                 o_go,
    output logic       [ NUM_TABLES-1:0]                 o_copy_start,
    output logic                                         o_copy_wb_bank,
    output logic       [ NUM_OWNERS-1:0]                 o_commit_done,
    output logic       [ NUM_OWNERS-1:0][          31:0] o_reject_cause,
    output logic       [ NUM_OWNERS-1:0]                 o_verdict_ready,
    output logic       [ NUM_OWNERS-1:0]                 o_verdict_good,
    output logic       [ NUM_OWNERS-1:0]                 o_copy_running,
    output logic       [NUM_OUTPUTS-1:0]                 o_frame_start,
    output logic       [NUM_OUTPUTS-1:0]                 o_frame_field,
    output logic       [NUM_OUTPUTS-1:0]                 o_port_cfg_send,
    output logic       [ NUM_LAYERS-1:0]                 o_layer_start,
    output logic       [ NUM_LAYERS-1:0]                 o_layer_field
);

  logic [NUM_OWNERS-1:0] go_r;
  logic [NUM_OWNERS-1:0] good_r;
  logic [NUM_OWNERS-1:0] done_pending_r;
  logic [NUM_OWNERS-1:0][31:0] cause_r;
  owner_e table_owner_r[NUM_TABLES];
  logic [NUM_TABLES-1:0] dirty_r;
  logic [NUM_TABLES-1:0] stale;
  logic wb_bank_r;
  logic [NUM_OUTPUTS-1:0] start_pending_r;
  logic [NUM_OUTPUTS-1:0] start_field_r;
  logic [NUM_OUTPUTS-1:0] frame_start_r;
  logic [NUM_OUTPUTS-1:0] frame_field_r;
  logic [NUM_OUTPUTS-1:0] port_send_r;
  logic [NUM_LAYERS-1:0] layer_start_r;
  logic [NUM_LAYERS-1:0] layer_field_r;

  logic [NUM_OWNERS-1:0] point;
  logic [NUM_OWNERS-1:0] running;
  logic [NUM_OWNERS:0] commit_by_owner;
  logic [NUM_OUTPUTS-1:0] frame_start;
  owner_e table_owner_next[NUM_TABLES];

  // Tables of each layer
  function automatic logic [TABLE_ID_W-1:0] layer_table(input int l);
    return (l < LAYER_V0) ? TBL_CLUT0 + TABLE_ID_W'(l) : TBL_SCOEF0 + TABLE_ID_W'(l - LAYER_V0);
  endfunction

  // Find the copies that each owner has running
  always_comb begin
    running = '0;
    for (int k = 0; k < NUM_OWNERS; k++) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (i_table_busy[t] && (2'(table_owner_r[t]) == 2'(k))) begin
          running[k] = 1'b1;
        end
      end
    end
  end

  // Find the commit points
  // An enabled output waits for its commit-line event even while its port
  // starts or is held in reset, so its point never depends on when the port's
  // running level crosses into the core. A disabled output whose port still
  // runs on kept settings also waits, so that the port's frame is never cut.
  always_comb begin
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      point[k] = go_r[k] && (!(i_out_enable[k] || i_port_running[k]) || i_commit_evt[k]);
    end
    point[OWNER_WB_INDEX] = go_r[OWNER_WB_INDEX] && !i_wb_busy;
    o_commit = point & {NUM_OWNERS{i_ready}} & i_good;
    o_reject = point & {NUM_OWNERS{i_ready}} & ~i_good;
  end

  assign commit_by_owner = {1'b0, o_commit};

  // Track the tables written since their last copy started
  // A write in the cycle of a commit is part of that commit's copy. Every
  // table counts as written after a reset, since its active copy is unknown.
  assign stale = dirty_r | i_table_write | i_table_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '1;
    end else begin
      dirty_r <= (dirty_r | i_table_write) & ~o_copy_start;
    end
  end

  // Start the copies of each commit
  // A commit copies only a table that differs from its active copy, so that
  // the frame start does not wait for copies that change nothing. It restarts
  // a copy that an earlier commit left running. Write-back's scaler is copied
  // at every commit, since a commit fills the copy that its running frame
  // does not use.
  always_comb begin
    o_copy_start = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      table_owner_next[t] = table_owner_r[t];
    end
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      if (o_commit[k] && stale[TBL_GAMMA0+TABLE_ID_W'(k)]) begin
        o_copy_start[TBL_GAMMA0+TABLE_ID_W'(k)] = 1'b1;
        table_owner_next[TBL_GAMMA0+TABLE_ID_W'(k)] = owner_e'(k);
      end
    end
    o_copy_start[TBL_SCOEF_WB] = o_commit[OWNER_WB_INDEX];
    if (o_commit[OWNER_WB_INDEX]) begin
      table_owner_next[TBL_SCOEF_WB] = OWNER_WB;
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (commit_by_owner[i_layer_shadow[l].owner] && stale[layer_table(l)]) begin
        o_copy_start[layer_table(l)] = 1'b1;
        table_owner_next[layer_table(l)] = i_layer_shadow[l].owner;
      end
    end
  end

  // Keep GO, verdict status and copy owners
  // A GO written in the cycle of a commit stays pending.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= '0;
      good_r <= '0;
      done_pending_r <= '0;
      cause_r <= '0;
      wb_bank_r <= 1'b0;
      for (int t = 0; t < NUM_TABLES; t++) begin
        table_owner_r[t] <= OWNER_NONE;
      end
    end else begin
      go_r <= (go_r & ~(o_commit | o_reject)) | (i_go_write ? i_go_bits : '0);
      for (int k = 0; k < NUM_OWNERS; k++) begin
        if (go_r[k] && i_ready) begin
          good_r[k] <= i_good[k];
        end
        if (o_reject[k]) begin
          cause_r[k] <= {12'h0, i_layers[k], 16'(i_cause[k])};
        end
      end
      done_pending_r <= (done_pending_r & ~o_commit_done) | o_commit;
      if (o_commit[OWNER_WB_INDEX]) begin
        wb_bank_r <= !wb_bank_r;
      end
      for (int t = 0; t < NUM_TABLES; t++) begin
        table_owner_r[t] <= table_owner_next[t];
      end
    end
  end

  assign o_commit_done = done_pending_r & ~running;

  // Start frames and fields once the copies have ended
  assign frame_start   = start_pending_r & ~running[NUM_OUTPUTS-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pending_r <= '0;
      start_field_r <= '0;
      frame_start_r <= '0;
      frame_field_r <= '0;
      port_send_r <= '0;
      layer_start_r <= '0;
      layer_field_r <= '0;
    end else begin
      start_pending_r <= (start_pending_r & ~frame_start) | i_commit_evt | i_field_evt;
      for (int k = 0; k < NUM_OUTPUTS; k++) begin
        if (i_commit_evt[k] || i_field_evt[k]) begin
          start_field_r[k] <= i_field_evt[k];
        end
      end
      frame_start_r <= frame_start;
      frame_field_r <= start_field_r;
      port_send_r   <= o_commit[NUM_OUTPUTS-1:0];
      for (int l = 0; l < NUM_LAYERS; l++) begin
        layer_start_r[l] <= i_layer_change[l] ||
            (i_wb_start && (i_layer_active[l].owner == OWNER_WB));
        layer_field_r[l] <= 1'b0;
        for (int k = 0; k < NUM_OUTPUTS; k++) begin
          if (frame_start[k] && (2'(i_layer_active[l].owner) == 2'(k))) begin
            layer_start_r[l] <= 1'b1;
            layer_field_r[l] <= start_field_r[k];
          end
        end
      end
    end
  end

  assign o_go = go_r;
  assign o_copy_wb_bank = wb_bank_r;
  assign o_reject_cause = cause_r;
  assign o_verdict_ready = go_r & {NUM_OWNERS{i_ready}};
  assign o_verdict_good = good_r;
  assign o_copy_running = running;
  assign o_frame_start = frame_start_r;
  assign o_frame_field = frame_field_r;
  assign o_port_cfg_send = port_send_r;
  assign o_layer_start = layer_start_r;
  assign o_layer_field = layer_field_r;

  commit_needs_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_commit | o_reject) & ~go_r) == '0);

  commit_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_commit & o_reject) == '0);

  commit_field_event_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_commit_evt & i_field_evt) == '0);

  commit_needs_good_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_commit & ~({NUM_OWNERS{i_ready}} & i_good)) == '0);

  reject_needs_bad_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_reject & ~({NUM_OWNERS{i_ready}} & ~i_good)) == '0);

  // Decide a pending GO at every commit point with a ready verdict
  commit_at_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_commit | o_reject) == (go_r & {NUM_OWNERS{i_ready}} &
      {!i_wb_busy, i_commit_evt | ~(i_out_enable | i_port_running)}));

  commit_copies_only_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_copy_start & ~stale & ~(NUM_TABLES'(1) << TBL_SCOEF_WB)) == '0);

  commit_done_after_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_commit_done & running) == '0);

  commit_frame_start_after_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (frame_start & running[NUM_OUTPUTS-1:0]) == '0);

endmodule
