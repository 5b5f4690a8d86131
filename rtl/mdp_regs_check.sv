// Configuration checker

module mdp_regs_check
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_restart,
    input  out_cfg_t   [NUM_OUTPUTS-1:0]                 i_out_shadow,
    input  out_cfg_t   [NUM_OUTPUTS-1:0]                 i_out_active,
    input  layer_cfg_t [ NUM_LAYERS-1:0]                 i_layer_shadow,
    input  layer_cfg_t [ NUM_LAYERS-1:0]                 i_layer_active,
    input  wb_cfg_t                                      i_wb_shadow,
    input  logic       [ NUM_OWNERS-1:0]                 i_go,
    output logic                                         o_ready,
    output logic       [ NUM_OWNERS-1:0]                 o_good,
    output logic       [ NUM_OWNERS-1:0][    RULE_W-1:0] o_cause,
    output logic       [ NUM_OWNERS-1:0][NUM_LAYERS-1:0] o_layers,
    output derived_t   [ NUM_LAYERS-1:0]                 o_derived
);

  localparam int unsigned AGE_W = $clog2(CHECK_LATENCY + 1);
  localparam int unsigned NUM_RINGS = 2 * NUM_LAYERS;
  localparam int unsigned RING_IDX_W = $clog2(NUM_RINGS);
  localparam int unsigned RING_END_W = PBUF_SEG_W + 1;
  localparam int unsigned LAYER_IDX_W = $clog2(NUM_LAYERS);

  // Schedule, in cycles after the last event
  localparam logic [AGE_W-1:0] C_FIRST = AGE_W'(1);
  localparam logic [AGE_W-1:0] C_SUM = AGE_W'(2);
  localparam logic [AGE_W-1:0] C_COMPARE = AGE_W'(3);
  localparam logic [AGE_W-1:0] C_PREP = AGE_W'(144);
  localparam logic [AGE_W-1:0] C_RING = AGE_W'(145);
  localparam logic [AGE_W-1:0] C_AGGREGATE = AGE_W'(154);
  localparam logic [AGE_W-1:0] C_READY = AGE_W'(CHECK_LATENCY);

  logic [AGE_W-1:0] count_r;

  // Layer engine
  logic [LAYER_IDX_W-1:0] layer_idx_r;
  logic [LAYER_IDX_W-1:0] next_layer;
  logic engine_start;
  logic engine_done;
  derived_t engine_derived;
  logic [RULE_W-1:0] engine_fail;
  layer_cfg_t engine_cfg;
  owner_e engine_owner;
  logic [RULE_W-1:0] layer_fail_r[NUM_LAYERS];
  derived_t [NUM_LAYERS-1:0] derived_r;

  // Owner rules
  logic [NUM_OUTPUTS-1:0] out_fail_timing;
  logic [NUM_OUTPUTS-1:0] out_fail_commit_line;
  logic [RULE_W-1:0] wb_fail;

  // Rings and ownership
  logic [NUM_RINGS-1:0] shadow_use_r;
  logic [NUM_RINGS-1:0] shadow_pending_r;
  owner_e shadow_owner_r[NUM_RINGS];
  logic [PBUF_SEG_W-1:0] shadow_base_r[NUM_RINGS];
  logic [RING_END_W-1:0] shadow_end_r[NUM_RINGS];
  logic [NUM_RINGS-1:0] active_use_r;
  owner_e active_owner_r[NUM_RINGS];
  logic [PBUF_SEG_W-1:0] active_base_r[NUM_RINGS];
  logic [RING_END_W-1:0] active_end_r[NUM_RINGS];
  logic [NUM_RINGS-1:0] ring_conflict_r;
  logic [NUM_LAYERS-1:0] owner_fail_r;
  logic [RING_IDX_W-1:0] ring_sel;
  logic ring_conflict;
  logic [NUM_OWNERS:0] go_by_owner;

  // Verdicts
  logic [NUM_LAYERS-1:0][RULE_W-1:0] layer_bits;
  logic [NUM_OWNERS-1:0][RULE_W-1:0] cause;
  logic [NUM_OWNERS-1:0][NUM_LAYERS-1:0] layers;

  // Count cycles since the last event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_restart) begin
      count_r <= C_FIRST;
    end else if (count_r != C_READY) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_ready = count_r == C_READY;

  // Walk the layers through the engine
  assign engine_start = (count_r == C_FIRST) || (engine_done && (layer_idx_r != 2'(NUM_LAYERS - 1)));
  assign next_layer = (count_r == C_FIRST) ? '0 : layer_idx_r + 1'b1;
  assign engine_cfg = i_layer_shadow[next_layer];
  assign engine_owner = engine_cfg.owner;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_idx_r <= '0;
    end else if (engine_start) begin
      layer_idx_r <= next_layer;
    end
  end

  mdp_regs_check_layer u_layer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (engine_start),
      .i_cfg        (engine_cfg),
      .i_video      (next_layer >= 2'(LAYER_V0)),
      .i_owner_wb   (engine_owner == OWNER_WB),
      .i_area_w     (i_out_shadow[engine_owner==OWNER_OUT1].port.hact),
      .i_area_h     (i_out_shadow[engine_owner==OWNER_OUT1].port.vact),
      .i_line_budget(i_out_shadow[engine_owner==OWNER_OUT1].line_budget),
      .o_done       (engine_done),
      .o_derived    (engine_derived),
      .o_fail       (engine_fail)
  );

  // Keep each layer's results
  always_ff @(posedge i_clk) begin
    if (engine_done) begin
      layer_fail_r[layer_idx_r] <= engine_fail;
      derived_r[layer_idx_r] <= engine_derived;
    end
  end

  // Check the owners' own rules
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_out
    mdp_regs_check_out u_out (
        .i_clk             (i_clk),
        .i_sum             (count_r == C_SUM),
        .i_compare         (count_r == C_COMPARE),
        .i_cfg             (i_out_shadow[k]),
        .o_fail_timing     (out_fail_timing[k]),
        .o_fail_commit_line(out_fail_commit_line[k])
    );
  end

  mdp_regs_check_wb u_wb (
      .i_clk         (i_clk),
      .i_sum         (count_r == C_SUM),
      .i_compare     (count_r == C_COMPARE),
      .i_cfg         (i_wb_shadow),
      .i_out_shadow  (i_out_shadow),
      .i_out_active  (i_out_active),
      .i_out_go      (i_go[NUM_OUTPUTS-1:0]),
      .i_layer_shadow(i_layer_shadow),
      .o_fail        (wb_fail)
  );

  // Gather the rings of every set
  assign go_by_owner = {1'b0, i_go};

  // A shadow ring counts against another when both belong to one set or the
  // other one's owner has GO pending. An active ring counts against the sets
  // of the other owners.
  always_ff @(posedge i_clk) begin
    if (count_r == C_PREP) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        shadow_use_r[r] <= (i_layer_shadow[r/2].owner != OWNER_NONE) &&
            (((r % 2) == 0) ? fmt_defined(
            i_layer_shadow[r/2].fmt
        ) : fmt_two_plane(
            i_layer_shadow[r/2].fmt
        )) && (i_layer_shadow[r/2].ring[r%2].size != '0);
        shadow_pending_r[r] <= go_by_owner[i_layer_shadow[r/2].owner];
        shadow_owner_r[r] <= i_layer_shadow[r/2].owner;
        shadow_base_r[r] <= i_layer_shadow[r/2].ring[r%2].base;
        shadow_end_r[r] <= {1'b0, i_layer_shadow[r/2].ring[r%2].base} +
            {1'b0, i_layer_shadow[r/2].ring[r%2].size};
        active_use_r[r] <= (i_layer_active[r/2].owner != OWNER_NONE) &&
            (((r % 2) == 0) ? fmt_defined(
            i_layer_active[r/2].fmt
        ) : fmt_two_plane(
            i_layer_active[r/2].fmt
        )) && (i_layer_active[r/2].ring[r%2].size != '0);
        active_owner_r[r] <= i_layer_active[r/2].owner;
        active_base_r[r] <= i_layer_active[r/2].ring[r%2].base;
        active_end_r[r] <= {1'b0, i_layer_active[r/2].ring[r%2].base} +
            {1'b0, i_layer_active[r/2].ring[r%2].size};
      end
    end
  end

  // Find ownership faults
  always_ff @(posedge i_clk) begin
    if (count_r == C_PREP) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        owner_fail_r[l] <= 1'b0;
        if (i_layer_shadow[l].owner != OWNER_NONE) begin
          if ((i_layer_active[l].owner != OWNER_NONE) &&
              (i_layer_active[l].owner != i_layer_shadow[l].owner)) begin
            owner_fail_r[l] <= 1'b1;
          end
          for (int m = 0; m < NUM_LAYERS; m++) begin
            if ((m != l) && (i_layer_shadow[m].owner == i_layer_shadow[l].owner) &&
                (i_layer_shadow[m].zorder == i_layer_shadow[l].zorder)) begin
              owner_fail_r[l] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Test one ring a cycle against all others
  assign ring_sel = RING_IDX_W'(count_r - C_RING);

  always_comb begin
    ring_conflict = 1'b0;
    for (int t = 0; t < NUM_RINGS; t++) begin
      if ((RING_IDX_W'(t) != ring_sel) && shadow_use_r[t] &&
          ((shadow_owner_r[t] == shadow_owner_r[ring_sel]) || shadow_pending_r[t]) &&
          ({1'b0, shadow_base_r[ring_sel]} < shadow_end_r[t]) &&
          ({1'b0, shadow_base_r[t]} < shadow_end_r[ring_sel])) begin
        ring_conflict = 1'b1;
      end
      if (active_use_r[t] && (active_owner_r[t] != shadow_owner_r[ring_sel]) &&
          ({1'b0, shadow_base_r[ring_sel]} < active_end_r[t]) &&
          ({1'b0, active_base_r[t]} < shadow_end_r[ring_sel])) begin
        ring_conflict = 1'b1;
      end
    end
    ring_conflict = ring_conflict && shadow_use_r[ring_sel];
  end

  always_ff @(posedge i_clk) begin
    if ((count_r >= C_RING) && (count_r < C_RING + AGE_W'(NUM_RINGS))) begin
      ring_conflict_r[ring_sel] <= ring_conflict;
    end
  end

  // Form the verdicts
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_bits[l] = layer_fail_r[l];
      layer_bits[l][RULE_OWNERSHIP] = owner_fail_r[l];
      layer_bits[l][RULE_RINGS] = layer_fail_r[l][RULE_RINGS] || ring_conflict_r[2*l] ||
          ring_conflict_r[2*l+1];
    end
    for (int k = 0; k < NUM_OWNERS; k++) begin
      cause[k] = '0;
      // Apply an owner's own rules only while its shadow bank is enabled
      if (k < NUM_OUTPUTS) begin
        if (i_out_shadow[k].port.enable) begin
          cause[k][RULE_TIMING] = out_fail_timing[k];
          cause[k][RULE_COMMIT_LINE] = out_fail_commit_line[k];
        end
      end else if (i_wb_shadow.enable) begin
        cause[k] = wb_fail;
      end
      layers[k] = '0;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (2'(i_layer_shadow[l].owner) == 2'(k)) begin
          cause[k] = cause[k] | layer_bits[l];
          layers[k][l] = layer_bits[l] != '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_r == C_AGGREGATE) begin
      o_cause  <= cause;
      o_layers <= layers;
      for (int k = 0; k < NUM_OWNERS; k++) begin
        o_good[k] <= cause[k] == '0;
      end
    end
  end

  assign o_derived = derived_r;

  check_engine_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_done |-> count_r < C_PREP);

  check_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= C_READY);

endmodule
