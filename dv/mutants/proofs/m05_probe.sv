// Blender invariants for the m05 proof

module m05_probe
  import mdp_pkg::*;
(
    input logic        [12:0]                           i_valid,
    input logic        [ 3:0]                           i_used,
    input logic        [ 3:0][       1:0]               i_layer,
    input alpha_mode_e [ 3:0]                           i_alpha_mode,
    input logic        [ 3:0][COMP_W-1:0]               i_global,
    input logic        [ 3:0]                           i_src_key_en,
    input logic        [ 3:0][ KEY_W-1:0]               i_src_key,
    input logic        [ 3:0]                           i_dst_key_en,
    input logic        [ 3:0][ KEY_W-1:0]               i_dst_key,
    input logic        [ 3:0][   PPC-1:0]               i_join_mask,
    input pix_t        [ 3:0][   PPC-1:0]               i_join_pix,
    input logic        [ 3:0]                           i_join_premult,
    input logic        [ 3:0][   PPC-1:0]               i_p1_apply,
    input logic        [ 3:0]                           i_p1_premult,
    input pix_t        [ 3:0][   PPC-1:0]               i_p1_pix,
    input logic        [ 3:0][   PPC-1:0][2*COMP_W-1:0] i_p1_product,
    input logic        [ 3:0][   PPC-1:0]               i_p2_apply,
    input logic        [ 3:0]                           i_p2_premult,
    input logic        [ 3:0][   PPC-1:0][3*COMP_W-1:0] i_p2_color,
    input logic        [ 3:0][   PPC-1:0][  COMP_W-1:0] i_p2_alpha,
    input logic        [ 3:0][   PPC-1:0]               i_p3_apply,
    input logic        [ 3:0]                           i_p3_raw,
    input logic        [ 3:0][   PPC-1:0][3*COMP_W-1:0] i_p3_color,
    input logic        [ 3:0][   PPC-1:0][  COMP_W-1:0] i_p3_alpha,
    input logic        [ 3:0][   PPC-1:0][6*COMP_W-1:0] i_p3_product,
    input logic        [ 3:0][   PPC-1:0]               i_p4_apply,
    input pix_t        [ 3:0][   PPC-1:0]               i_p4_term,
    input logic        [ 1:0][   PPC-1:0]               i_d1_apply,
    input pix_t        [ 1:0][   PPC-1:0]               i_d1_term,
    input logic        [ 3:0][   PPC-1:0]               i_d2_apply,
    input pix_t        [ 3:0][   PPC-1:0]               i_d2_term,
    input logic        [ 5:0][   PPC-1:0]               i_d3_apply,
    input pix_t        [ 5:0][   PPC-1:0]               i_d3_term,
    input logic        [ 3:0][   PPC-1:0]               i_a_keep,
    input logic        [ 3:0][   PPC-1:0][4*COMP_W-1:0] i_a_dst,
    input logic        [ 3:0][   PPC-1:0][4*COMP_W-1:0] i_a_term,
    input logic        [ 3:0][   PPC-1:0][8*COMP_W-1:0] i_a_product,
    input pix_t        [ 3:0][   PPC-1:0]               i_b_dst,
    input beat_t       [15:0]                           i_out_mem,
    input logic                                         i_o_valid,
    input beat_t                                        i_o_beat,
    input logic        [ 3:0]                           i_o_layer_ready
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned BANK_W = 2 + COMP_W + 1 + KEY_W + 1 + KEY_W;
  localparam int unsigned SOURCE = 1;
  localparam int unsigned FIRST_DELAY = 5;
  localparam int unsigned CHECK_W = 4096;

  typedef logic [BANK_W-1:0] bank_t;

  bank_t [SLOTS-1:0] bank;

  logic [SLOTS-1:0][1+BANK_W:0] used_bank;
  logic [SLOTS-1:0][PPC-1:0][PIX_W+BANK_W:0] join_beat;
  logic [SLOTS-1:0][PPC-1:0] p1_apply;
  logic [SLOTS-1:0][PPC-1:0] p2_apply;
  logic [SLOTS-1:0][PPC-1:0] p3_apply;
  logic [SLOTS-1:0][PPC-1:0] p4_apply;
  logic [SLOTS-1:0][PPC-1:0][PIX_W+2*COMP_W+BANK_W:0] p1_beat;
  logic [SLOTS-1:0][PPC-1:0][4*COMP_W+BANK_W:0] p2_beat;
  logic [SLOTS-1:0][PPC-1:0][10*COMP_W+BANK_W:0] p3_beat;
  logic [SLOTS-1:0][PPC-1:0][PIX_W+BANK_W-1:0] p4_beat;
  logic [1:0][PPC-1:0] d1_apply;
  logic [3:0][PPC-1:0] d2_apply;
  logic [5:0][PPC-1:0] d3_apply;
  logic [1:0][PPC-1:0][PIX_W+BANK_W-1:0] d1_beat;
  logic [3:0][PPC-1:0][PIX_W+BANK_W-1:0] d2_beat;
  logic [5:0][PPC-1:0][PIX_W+BANK_W-1:0] d3_beat;
  logic [SLOTS-1:0][PPC-1:0] stage_keep;
  logic [SLOTS-1:0][PPC-1:0][4*COMP_W-1:0] stage_dst;
  logic [SLOTS-1:0][PPC-1:0][12*COMP_W-1:0] stage_blend;
  pix_t [SLOTS-1:0][PPC-1:0] stage_out;

  // Gather the bank fields of each slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bank[s] = {
        i_alpha_mode[s], i_global[s], i_src_key_en[s], i_src_key[s], i_dst_key_en[s], i_dst_key[s]
      };
      used_bank[s] = i_used[s] ? {i_layer[s], bank[s]} : '0;
    end
  end

  // Keep the joined pixels of valid beats
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < PPC; p++) begin
        join_beat[s][p] = (i_valid[0] && i_join_mask[s][p]) ?
            {i_join_pix[s][p], i_join_premult[s], bank[s]} : '0;
      end
    end
  end

  // Keep the source terms of valid beats
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      p1_apply[s] = i_valid[SOURCE] ? i_p1_apply[s] : '0;
      p2_apply[s] = i_valid[SOURCE+1] ? i_p2_apply[s] : '0;
      p3_apply[s] = i_valid[SOURCE+2] ? i_p3_apply[s] : '0;
      p4_apply[s] = i_valid[SOURCE+3] ? i_p4_apply[s] : '0;
      for (int p = 0; p < PPC; p++) begin
        p1_beat[s][p] = p1_apply[s][p] ?
            {i_p1_pix[s][p], i_p1_product[s][p], i_p1_premult[s], bank[s]} : '0;
        p2_beat[s][p] = p2_apply[s][p] ?
            {i_p2_color[s][p], i_p2_alpha[s][p], i_p2_premult[s], bank[s]} : '0;
        p3_beat[s][p] = p3_apply[s][p] ?
            {i_p3_color[s][p], i_p3_alpha[s][p], i_p3_product[s][p], i_p3_raw[s], bank[s]} : '0;
        p4_beat[s][p] = p4_apply[s][p] ? {i_p4_term[s][p], bank[s]} : '0;
      end
    end
  end

  // Keep the delayed terms of valid beats
  always_comb begin
    for (int k = 0; k < 6; k++) begin
      if (k < 2) begin
        d1_apply[k] = i_valid[FIRST_DELAY+k] ? i_d1_apply[k] : '0;
        for (int p = 0; p < PPC; p++) begin
          d1_beat[k][p] = d1_apply[k][p] ? {i_d1_term[k][p], bank[1]} : '0;
        end
      end
      if (k < 4) begin
        d2_apply[k] = i_valid[FIRST_DELAY+k] ? i_d2_apply[k] : '0;
        for (int p = 0; p < PPC; p++) begin
          d2_beat[k][p] = d2_apply[k][p] ? {i_d2_term[k][p], bank[2]} : '0;
        end
      end
      d3_apply[k] = i_valid[FIRST_DELAY+k] ? i_d3_apply[k] : '0;
      for (int p = 0; p < PPC; p++) begin
        d3_beat[k][p] = d3_apply[k][p] ? {i_d3_term[k][p], bank[3]} : '0;
      end
    end
  end

  // Keep the blend stages of valid beats
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      stage_keep[s] = i_valid[FIRST_DELAY+2*s] ? i_a_keep[s] : '0;
      for (int p = 0; p < PPC; p++) begin
        stage_dst[s][p] = i_valid[FIRST_DELAY+2*s] ? i_a_dst[s][p] : '0;
        stage_blend[s][p] = (i_valid[FIRST_DELAY+2*s] && !i_a_keep[s][p]) ?
            {i_a_term[s][p], i_a_product[s][p]} : '0;
        stage_out[s][p] = i_valid[FIRST_DELAY+2*s+1] ? i_b_dst[s][p] : '0;
      end
    end
  end

  // Flag unknown bits in each group
  function automatic logic known(input logic [CHECK_W-1:0] value);
    return (^value) !== 1'bx;
  endfunction

  (* keep *)logic ok_bank;
  (* keep *)logic ok_join;
  (* keep *)logic ok_source;
  (* keep *)logic ok_delay;
  (* keep *)logic ok_stage;
  (* keep *)logic ok_queue;
  (* keep *)logic ok_ports;

  assign ok_bank = known(CHECK_W'(used_bank));
  assign ok_join = known(CHECK_W'(join_beat)) && known(CHECK_W'(i_join_mask));
  assign ok_source = known(
      CHECK_W'({p1_apply, p2_apply, p3_apply, p4_apply})
  ) && known(
      CHECK_W'(p1_beat)
  ) && known(
      CHECK_W'(p2_beat)
  ) && known(
      CHECK_W'(p3_beat)
  ) && known(
      CHECK_W'(p4_beat)
  );
  assign ok_delay = known(
      CHECK_W'({d1_apply, d2_apply, d3_apply})
  ) && known(
      CHECK_W'(d1_beat)
  ) && known(
      CHECK_W'(d2_beat)
  ) && known(
      CHECK_W'(d3_beat)
  );
  assign ok_stage = known(
      CHECK_W'({stage_keep, stage_dst})
  ) && known(
      CHECK_W'(stage_blend)
  ) && known(
      CHECK_W'(stage_out)
  );
  assign ok_queue = known(CHECK_W'(i_out_mem));
  assign ok_ports = known(CHECK_W'({i_o_valid, i_o_beat, i_o_layer_ready}));

endmodule

// Attach the probe to the blender
`define M05_SLOTS(name) {g_slot[3].name, g_slot[2].name, g_slot[1].name, g_slot[0].name}

bind mdp_blend m05_probe u_m05_probe (
    .i_valid(pipe_valid_r),
    .i_used(slot_used_r),
    .i_layer(slot_layer_r),
    .i_alpha_mode(slot_alpha_mode_r),
    .i_global(slot_global_r),
    .i_src_key_en(slot_src_key_en_r),
    .i_src_key(slot_src_key_r),
    .i_dst_key_en(slot_dst_key_en_r),
    .i_dst_key(slot_dst_key_r),
    .i_join_mask(join_mask_r),
    .i_join_pix(join_pix_r),
    .i_join_premult(join_premult_r),
    .i_p1_apply(`M05_SLOTS(u_source.p1_apply_r)),
    .i_p1_premult(`M05_SLOTS(u_source.p1_premult_r)),
    .i_p1_pix(`M05_SLOTS(u_source.p1_pix_r)),
    .i_p1_product(`M05_SLOTS(u_source.p1_alpha_product_r)),
    .i_p2_apply(`M05_SLOTS(u_source.p2_apply_r)),
    .i_p2_premult(`M05_SLOTS(u_source.p2_premult_r)),
    .i_p2_color(`M05_SLOTS(u_source.p2_color_r)),
    .i_p2_alpha(`M05_SLOTS(u_source.p2_alpha_r)),
    .i_p3_apply(`M05_SLOTS(u_source.p3_apply_r)),
    .i_p3_raw(`M05_SLOTS(u_source.p3_raw_r)),
    .i_p3_color(`M05_SLOTS(u_source.p3_color_r)),
    .i_p3_alpha(`M05_SLOTS(u_source.p3_alpha_r)),
    .i_p3_product(`M05_SLOTS(u_source.p3_product_r)),
    .i_p4_apply(`M05_SLOTS(u_source.p4_apply_r)),
    .i_p4_term(`M05_SLOTS(u_source.p4_term_r)),
    .i_d1_apply(g_slot[1].g_delay.apply_r),
    .i_d1_term(g_slot[1].g_delay.term_r),
    .i_d2_apply(g_slot[2].g_delay.apply_r),
    .i_d2_term(g_slot[2].g_delay.term_r),
    .i_d3_apply(g_slot[3].g_delay.apply_r),
    .i_d3_term(g_slot[3].g_delay.term_r),
    .i_a_keep(`M05_SLOTS(u_stage.a_keep_r)),
    .i_a_dst(`M05_SLOTS(u_stage.a_dst_r)),
    .i_a_term(`M05_SLOTS(u_stage.a_term_r)),
    .i_a_product(`M05_SLOTS(u_stage.a_product_r)),
    .i_b_dst(`M05_SLOTS(u_stage.b_dst_r)),
    .i_out_mem({
      u_out.mem_r[15],
      u_out.mem_r[14],
      u_out.mem_r[13],
      u_out.mem_r[12],
      u_out.mem_r[11],
      u_out.mem_r[10],
      u_out.mem_r[9],
      u_out.mem_r[8],
      u_out.mem_r[7],
      u_out.mem_r[6],
      u_out.mem_r[5],
      u_out.mem_r[4],
      u_out.mem_r[3],
      u_out.mem_r[2],
      u_out.mem_r[1],
      u_out.mem_r[0]
    }),
    .i_o_valid(o_valid),
    .i_o_beat(o_beat),
    .i_o_layer_ready(o_layer_ready)
);

`undef M05_SLOTS
