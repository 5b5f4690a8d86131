// Layer blender of one output

module mdp_blend
  import mdp_pkg::*;
#(
    parameter int unsigned OUTPUT_INDEX = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Only the area size and the background of the output bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_cfg_t                    i_out_cfg,
    // Only the composition fields of the layer banks are used
    input  layer_cfg_t [NUM_LAYERS-1:0] i_layer_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_frame_start,
    input  logic       [NUM_LAYERS-1:0] i_layer_valid,
    output logic       [NUM_LAYERS-1:0] o_layer_ready,
    input  beat_t      [NUM_LAYERS-1:0] i_layer_beat,
    output logic                        o_valid,
    input  logic                        i_ready,
    output beat_t                       o_beat
);

  localparam int unsigned SLOTS = NUM_LAYERS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SOURCE_LATENCY = 4;
  localparam int unsigned STAGE_LATENCY = 2;
  localparam int unsigned LATENCY = 1 + SOURCE_LATENCY + STAGE_LATENCY * SLOTS;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_LEVEL_W = $clog2(SKID_DEPTH + 1);
  localparam owner_e OWNER = owner_e'(OUTPUT_INDEX);

  // Banks held for the frame
  logic        [    COORD_W-1:0]                   hact_r;
  logic        [    COORD_W-1:0]                   vact_r;
  pix_t                                            background_r;
  logic        [ NUM_LAYERS-1:0]                   layer_on_r;
  logic        [ NUM_LAYERS-1:0][     COORD_W-1:0] vis_x0_r;
  logic        [ NUM_LAYERS-1:0][     COORD_W-1:0] vis_x1_r;
  logic        [ NUM_LAYERS-1:0][     COORD_W-1:0] vis_y0_r;
  logic        [ NUM_LAYERS-1:0][     COORD_W-1:0] vis_y1_r;
  logic        [      SLOTS-1:0]                   slot_used_r;
  logic        [      SLOTS-1:0][      SLOT_W-1:0] slot_layer_r;
  alpha_mode_e [      SLOTS-1:0]                   slot_alpha_mode_r;
  logic        [      SLOTS-1:0][      COMP_W-1:0] slot_global_r;
  logic        [      SLOTS-1:0]                   slot_src_key_en_r;
  logic        [      SLOTS-1:0][       KEY_W-1:0] slot_src_key_r;
  logic        [      SLOTS-1:0]                   slot_dst_key_en_r;
  logic        [      SLOTS-1:0][       KEY_W-1:0] slot_dst_key_r;

  logic        [ NUM_LAYERS-1:0]                   layer_on;
  logic        [      SLOTS-1:0]                   slot_used;
  logic        [      SLOTS-1:0][      SLOT_W-1:0] slot_layer;

  // Layer inputs
  logic                                            skid_rst_n;
  logic        [ NUM_LAYERS-1:0]                   skid_valid;
  logic        [ NUM_LAYERS-1:0]                   skid_ready;
  logic        [ NUM_LAYERS-1:0]                   skid_pop;
  beat_t       [ NUM_LAYERS-1:0]                   skid_beat;
  logic        [ NUM_LAYERS-1:0][SKID_LEVEL_W-1:0] skid_level_unused;

  // Walk and join
  logic                                            token_valid;
  logic        [ NUM_LAYERS-1:0]                   token_need;
  logic        [ NUM_LAYERS-1:0][         PPC-1:0] token_mask;
  logic        [ NUM_LAYERS-1:0]                   token_layer_sol;
  logic        [ NUM_LAYERS-1:0]                   token_layer_eol;
  logic                                            token_sol;
  logic                                            token_eol;
  logic                                            token_eof;
  logic                                            inputs_ready;
  logic                                            credit;
  logic                                            fire;
  logic        [OUT_LEVEL_W-1:0]                   credit_used_r;

  // Datapath
  pix_t        [      SLOTS-1:0][         PPC-1:0] join_pix_r;
  logic        [      SLOTS-1:0][         PPC-1:0] join_mask_r;
  logic        [      SLOTS-1:0]                   join_premult_r;
  logic        [    LATENCY-1:0]                   pipe_valid_r;
  logic        [    LATENCY-1:0]                   pipe_sol_r;
  logic        [    LATENCY-1:0]                   pipe_eol_r;
  logic        [    LATENCY-1:0]                   pipe_eof_r;
  logic        [      SLOTS-1:0][         PPC-1:0] slot_apply;
  pix_t        [      SLOTS-1:0][         PPC-1:0] slot_term;
  pix_t        [        SLOTS:0][         PPC-1:0] composition;

  // Output queue
  logic                                            out_rst_n;
  logic                                            out_push_ready;
  beat_t                                           out_push_beat;
  logic        [OUT_LEVEL_W-1:0]                   out_level_unused;
  logic                                            out_pop;

  // Pick the layers of this output
  // The ready path uses the live bank, so that no layer of another owner is
  // ever acknowledged, even in the cycle after a commit.
  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      layer_on[layer] = (i_layer_cfg[layer].owner == OWNER) && i_layer_cfg[layer].vis;
    end
  end

  // Assign layers to z-order slots
  always_comb begin
    slot_used  = '0;
    slot_layer = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int layer = NUM_LAYERS - 1; layer >= 0; layer--) begin
        if (layer_on[layer] && (i_layer_cfg[layer].zorder == SLOT_W'(slot))) begin
          slot_used[slot]  = 1'b1;
          slot_layer[slot] = SLOT_W'(layer);
        end
      end
    end
  end

  // Hold the banks for the frame
  // A commit lands some cycles before its frame start. The rest of the old
  // frame keeps the bank it started with, so it stays aligned with its layers
  // until the frame start drops it.
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      hact_r <= i_out_cfg.port.hact;
      vact_r <= i_out_cfg.port.vact;
      background_r <= {
        expand8(i_out_cfg.bg_alpha),
        expand10(i_out_cfg.bg_color[3*PORT_COMP_W-1:2*PORT_COMP_W]),
        expand10(i_out_cfg.bg_color[2*PORT_COMP_W-1:PORT_COMP_W]),
        expand10(i_out_cfg.bg_color[PORT_COMP_W-1:0])
      };
      layer_on_r <= layer_on;
      slot_used_r <= slot_used;
      slot_layer_r <= slot_layer;
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        vis_x0_r[layer] <= i_layer_cfg[layer].vis_x0;
        vis_x1_r[layer] <= i_layer_cfg[layer].vis_x1;
        vis_y0_r[layer] <= i_layer_cfg[layer].vis_y0;
        vis_y1_r[layer] <= i_layer_cfg[layer].vis_y1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_alpha_mode_r[slot] <= i_layer_cfg[slot_layer[slot]].alpha_mode;
        slot_global_r[slot]     <= expand8(i_layer_cfg[slot_layer[slot]].global_alpha);
        slot_src_key_en_r[slot] <= i_layer_cfg[slot_layer[slot]].src_key_en;
        slot_src_key_r[slot]    <= i_layer_cfg[slot_layer[slot]].src_key;
        slot_dst_key_en_r[slot] <= i_layer_cfg[slot_layer[slot]].dst_key_en;
        slot_dst_key_r[slot]    <= i_layer_cfg[slot_layer[slot]].dst_key;
      end
    end
  end

  // Buffer each layer input
  // A transfer in the cycle of a frame start would belong to the old frame,
  // so the queues are held in reset for that cycle and take nothing.
  assign skid_rst_n = i_rst_n && !i_frame_start;

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_skid
    mdp_fifo #(
        .WIDTH(BEAT_W),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(skid_rst_n),
        .i_valid(i_layer_valid[layer] && layer_on[layer]),
        .o_ready(skid_ready[layer]),
        .i_data (i_layer_beat[layer]),
        .o_valid(skid_valid[layer]),
        .i_ready(skid_pop[layer]),
        .o_data (skid_beat[layer]),
        .o_level(skid_level_unused[layer])
    );

    assign o_layer_ready[layer] = skid_ready[layer] && layer_on[layer];
  end

  // Walk the active area
  mdp_blend_walk u_walk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_frame_start),
      .i_hact     (hact_r),
      .i_vact     (vact_r),
      .i_layer_on (layer_on_r),
      .i_vis_x0   (vis_x0_r),
      .i_vis_x1   (vis_x1_r),
      .i_vis_y0   (vis_y0_r),
      .i_vis_y1   (vis_y1_r),
      .i_take     (fire),
      .o_valid    (token_valid),
      .o_need     (token_need),
      .o_mask     (token_mask),
      .o_layer_sol(token_layer_sol),
      .o_layer_eol(token_layer_eol),
      .o_sol      (token_sol),
      .o_eol      (token_eol),
      .o_eof      (token_eof)
  );

  // Join the layers at each pair
  // Credits cover every beat between the join and the output queue, so the
  // pipeline never stalls and the queue never overflows.
  assign inputs_ready = &(skid_valid | ~token_need);
  assign credit = (credit_used_r < OUT_LEVEL_W'(OUT_DEPTH));
  assign fire = token_valid && inputs_ready && credit && !i_frame_start;
  assign skid_pop = token_need & {NUM_LAYERS{fire}};
  assign out_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      credit_used_r <= '0;
    end else if (fire && !out_pop) begin
      credit_used_r <= credit_used_r + 1'b1;
    end else if (out_pop && !fire) begin
      credit_used_r <= credit_used_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      join_pix_r[slot]     <= skid_beat[slot_layer_r[slot]].pix;
      join_premult_r[slot] <= skid_beat[slot_layer_r[slot]].premult;
      join_mask_r[slot]    <= token_mask[slot_layer_r[slot]] & {PPC{slot_used_r[slot]}};
    end
  end

  // Track beats through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LATENCY-2:0], fire};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_sol_r <= {pipe_sol_r[LATENCY-2:0], token_sol};
    pipe_eol_r <= {pipe_eol_r[LATENCY-2:0], token_eol};
    pipe_eof_r <= {pipe_eof_r[LATENCY-2:0], token_eof};
  end

  // Compose the slots from the bottom
  assign composition[0] = {PPC{background_r}};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [PPC-1:0] source_apply;
    pix_t [PPC-1:0] source_term;

    mdp_blend_source u_source (
        .i_clk       (i_clk),
        .i_pix       (join_pix_r[slot]),
        .i_mask      (join_mask_r[slot]),
        .i_premult   (join_premult_r[slot]),
        .i_alpha_mode(slot_alpha_mode_r[slot]),
        .i_global    (slot_global_r[slot]),
        .i_src_key_en(slot_src_key_en_r[slot]),
        .i_src_key   (slot_src_key_r[slot]),
        .o_apply     (source_apply),
        .o_term      (source_term)
    );

    // Delay the terms to the slot's stage
    if (slot == 0) begin : g_direct
      assign slot_apply[slot] = source_apply;
      assign slot_term[slot]  = source_term;
    end else begin : g_delay
      localparam int unsigned DELAY = STAGE_LATENCY * slot;

      logic [DELAY-1:0][PPC-1:0] apply_r;
      pix_t [DELAY-1:0][PPC-1:0] term_r;

      always_ff @(posedge i_clk) begin
        apply_r[0] <= source_apply;
        term_r[0]  <= source_term;
        for (int step = 1; step < DELAY; step++) begin
          apply_r[step] <= apply_r[step-1];
          term_r[step]  <= term_r[step-1];
        end
      end

      assign slot_apply[slot] = apply_r[DELAY-1];
      assign slot_term[slot]  = term_r[DELAY-1];
    end

    mdp_blend_stage u_stage (
        .i_clk       (i_clk),
        .i_dst       (composition[slot]),
        .i_apply     (slot_apply[slot]),
        .i_term      (slot_term[slot]),
        .i_dst_key_en(slot_dst_key_en_r[slot]),
        .i_dst_key   (slot_dst_key_r[slot]),
        .o_dst       (composition[slot+1])
    );
  end

  // Queue the composed beats
  assign out_rst_n = i_rst_n && !i_frame_start;

  always_comb begin
    out_push_beat         = '0;
    out_push_beat.pix     = composition[SLOTS];
    out_push_beat.pv      = '1;
    out_push_beat.premult = 1'b0;
    out_push_beat.sol     = pipe_sol_r[LATENCY-1];
    out_push_beat.eol     = pipe_eol_r[LATENCY-1];
    out_push_beat.eof     = pipe_eof_r[LATENCY-1];
  end

  mdp_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(out_rst_n),
      .i_valid(pipe_valid_r[LATENCY-1]),
      .o_ready(out_push_ready),
      .i_data (out_push_beat),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat),
      .o_level(out_level_unused)
  );

  // Assertions
  blend_queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start)
      pipe_valid_r[LATENCY-1] |-> out_push_ready);

  blend_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_used_r <= OUT_LEVEL_W'(OUT_DEPTH));

  blend_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> i_frame_start || (o_valid && $stable(
      o_beat
  )));

  blend_out_full_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_beat.pv == '1);

  blend_eof_ends_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_beat.eof |-> o_beat.eol);

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_ready_check
    blend_ready_only_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_layer_ready[layer] |-> i_layer_cfg[layer].owner == OWNER && i_layer_cfg[layer].vis);
  end

`ifndef SYNTHESIS
  // Check layer alignment while the banks are those of the frame start
  // A commit may restart a layer in the middle of a frame that is about to
  // be dropped, so the check stops at the first change of a layer bank.
  layer_cfg_t [NUM_LAYERS-1:0] check_layer_cfg_r;
  logic                        check_bank_moved_r;

  always_ff @(posedge i_clk) begin
    check_layer_cfg_r <= i_layer_cfg;
    if (!i_rst_n || i_frame_start) begin
      check_bank_moved_r <= 1'b0;
    end else if (i_layer_cfg != check_layer_cfg_r) begin
      check_bank_moved_r <= 1'b1;
    end
  end

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_align_check
    blend_layer_pixels_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || check_bank_moved_r)
        skid_pop[layer] |-> skid_beat[layer].pv == token_mask[layer]);

    blend_layer_rows_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || check_bank_moved_r)
        skid_pop[layer] |-> skid_beat[layer].sol == token_layer_sol[layer]
        && skid_beat[layer].eol == token_layer_eol[layer]);
  end
`endif

endmodule
