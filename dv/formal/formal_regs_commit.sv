// Commit of the shadow banks

module formal_regs_commit
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
#(
    parameter bit COMMIT_POINTS = 1'b0
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_write,
    input dec_kind_e                                   i_write_kind,
    input logic      [            1:0]                 i_write_unit,
    input logic      [  REG_IDX_W-1:0]                 i_write_index,
    input logic      [ APB_DATA_W-1:0]                 i_word,
    input dec_kind_e                                   i_read_kind,
    input logic      [            1:0]                 i_read_unit,
    input logic      [  REG_IDX_W-1:0]                 i_read_index,
    input derived_t  [ NUM_LAYERS-1:0]                 i_derived,
    input logic                                        i_go_write,
    input logic      [ NUM_OWNERS-1:0]                 i_go_bits,
    input logic                                        i_ready,
    input logic      [ NUM_OWNERS-1:0]                 i_good,
    input logic      [ NUM_OWNERS-1:0][    RULE_W-1:0] i_cause,
    input logic      [ NUM_OWNERS-1:0][NUM_LAYERS-1:0] i_layers,
    input logic      [NUM_OUTPUTS-1:0]                 i_commit_evt,
    input logic      [NUM_OUTPUTS-1:0]                 i_field_evt,
    input logic      [NUM_OUTPUTS-1:0]                 i_port_running,
    input logic                                        i_wb_busy,
    input logic                                        i_wb_start,
    input logic      [ NUM_TABLES-1:0]                 i_table_write,
    input logic      [ NUM_TABLES-1:0]                 i_table_busy
);

  // Banks
  logic       [ APB_DATA_W-1:0]       read_word;
  out_cfg_t   [NUM_OUTPUTS-1:0]       out_shadow;
  layer_cfg_t [ NUM_LAYERS-1:0]       layer_shadow;
  wb_cfg_t                            wb_shadow;
  out_cfg_t   [NUM_OUTPUTS-1:0]       out_active;
  layer_cfg_t [ NUM_LAYERS-1:0]       layer_active;
  wb_cfg_t                            wb_active;
  logic       [ NUM_LAYERS-1:0]       layer_change;
  layer_cfg_t [ NUM_LAYERS-1:0]       layer_committed;

  // Commit engine
  logic       [ NUM_OWNERS-1:0]       commit;
  logic       [NUM_OUTPUTS-1:0]       out_enable;
  logic       [ NUM_OWNERS-1:0]       reject;
  logic       [ NUM_OWNERS-1:0]       go;
  logic       [ NUM_TABLES-1:0]       copy_start;
  logic                               copy_wb_bank;
  logic       [ NUM_OWNERS-1:0]       commit_done;
  logic       [ NUM_OWNERS-1:0][31:0] reject_cause;
  logic       [ NUM_OWNERS-1:0]       verdict_ready;
  logic       [ NUM_OWNERS-1:0]       verdict_good;
  logic       [ NUM_OWNERS-1:0]       copy_running;
  logic       [NUM_OUTPUTS-1:0]       frame_start;
  logic       [NUM_OUTPUTS-1:0]       frame_field;
  logic       [NUM_OUTPUTS-1:0]       port_cfg_send;
  logic       [ NUM_LAYERS-1:0]       layer_start;
  logic       [ NUM_LAYERS-1:0]       layer_field;

  // Previous cycle
  logic                               started_r = 1'b0;
  logic                               rst_n_r;
  logic       [ NUM_OWNERS-1:0]       commit_r;
  out_cfg_t   [NUM_OUTPUTS-1:0]       out_shadow_r;
  out_cfg_t   [NUM_OUTPUTS-1:0]       out_active_r;
  layer_cfg_t [ NUM_LAYERS-1:0]       layer_committed_r;
  layer_cfg_t [ NUM_LAYERS-1:0]       layer_active_r;
  wb_cfg_t                            wb_shadow_r;
  wb_cfg_t                            wb_active_r;

  // GO as the specification keeps it
  logic       [ NUM_OWNERS-1:0]       pending_r;
  logic       [ NUM_OWNERS-1:0]       point;

  mdp_regs_bank u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (i_write),
      .i_write_kind  (i_write_kind),
      .i_write_unit  (i_write_unit),
      .i_write_index (i_write_index),
      .i_word        (i_word),
      .i_read_kind   (i_read_kind),
      .i_read_unit   (i_read_unit),
      .i_read_index  (i_read_index),
      .o_read_word   (read_word),
      .i_commit      (commit),
      .i_derived     (i_derived),
      .o_out_shadow  (out_shadow),
      .o_layer_shadow(layer_shadow),
      .o_wb_shadow   (wb_shadow),
      .o_out_active  (out_active),
      .o_layer_active(layer_active),
      .o_wb_active   (wb_active),
      .o_layer_change(layer_change)
  );

  mdp_regs_commit u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_go_write     (i_go_write),
      .i_go_bits      (i_go_bits),
      .i_ready        (i_ready),
      .i_good         (i_good),
      .i_cause        (i_cause),
      .i_layers       (i_layers),
      .i_commit_evt   (i_commit_evt),
      .i_field_evt    (i_field_evt),
      .i_out_enable   (out_enable),
      .i_port_running (i_port_running),
      .i_wb_busy      (i_wb_busy),
      .i_layer_shadow (layer_shadow),
      .i_layer_active (layer_active),
      .i_layer_change (layer_change),
      .i_wb_start     (i_wb_start),
      .i_table_write  (i_table_write),
      .i_table_busy   (i_table_busy),
      .o_commit       (commit),
      .o_reject       (reject),
      .o_go           (go),
      .o_copy_start   (copy_start),
      .o_copy_wb_bank (copy_wb_bank),
      .o_commit_done  (commit_done),
      .o_reject_cause (reject_cause),
      .o_verdict_ready(verdict_ready),
      .o_verdict_good (verdict_good),
      .o_copy_running (copy_running),
      .o_frame_start  (frame_start),
      .o_frame_field  (frame_field),
      .o_port_cfg_send(port_cfg_send),
      .o_layer_start  (layer_start),
      .o_layer_field  (layer_field)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Take one event of a port at a time
  always_comb begin
    assume ((i_commit_evt & i_field_evt) == '0);
  end

  // Add the checker's derived values to each layer's shadow registers
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_committed[l]            = layer_shadow[l];
      layer_committed[l].vis        = i_derived[l].vis;
      layer_committed[l].vis_x0     = i_derived[l].vis_x0;
      layer_committed[l].vis_x1     = i_derived[l].vis_x1;
      layer_committed[l].vis_y0     = i_derived[l].vis_y0;
      layer_committed[l].vis_y1     = i_derived[l].vis_y1;
      layer_committed[l].src_x      = i_derived[l].src_x;
      layer_committed[l].src_y      = i_derived[l].src_y;
      layer_committed[l].src_w      = i_derived[l].src_w;
      layer_committed[l].src_h      = i_derived[l].src_h;
      layer_committed[l].src_hphase = i_derived[l].src_hphase;
      layer_committed[l].src_vphase = i_derived[l].src_vphase;
      layer_committed[l].vcrop_x = i_derived[l].vcrop_x;
      layer_committed[l].vcrop_y = i_derived[l].vcrop_y;
      layer_committed[l].vcrop_w = i_derived[l].vcrop_w;
      layer_committed[l].vcrop_h = i_derived[l].vcrop_h;
      layer_committed[l].walk = i_derived[l].walk;
    end
  end

  // Keep the previous cycle
  always_ff @(posedge i_clk) begin
    rst_n_r           <= i_rst_n;
    commit_r          <= commit;
    out_shadow_r      <= out_shadow;
    out_active_r      <= out_active;
    layer_committed_r <= layer_committed;
    layer_active_r    <= layer_active;
    wb_shadow_r       <= wb_shadow;
    wb_active_r       <= wb_active;
  end

  // Keep GO pending from its write to the commit or rejection of its owner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~(commit | reject)) | (i_go_write ? i_go_bits : '0);
    end
  end

  // Find the commit points of the specification
  always_comb begin
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      out_enable[k] = out_active[k].port.enable;
      point[k] = i_commit_evt[k] || !(out_enable[k] || i_port_running[k]);
    end
    point[OWNER_WB_INDEX] = !i_wb_busy;
  end

  // Check that an active bank changes only at its owner's commit, to the shadow before it
  always_comb begin
    if (started_r && !rst_n_r) begin
      reset_output : assert (out_active == {NUM_OUTPUTS{out_reset()}});
      reset_layer : assert (layer_active == {NUM_LAYERS{layer_reset()}});
      reset_wb : assert (wb_active == wb_reset());
    end
    if (started_r && rst_n_r) begin
      wb_bank : assert (wb_active == (commit_r[OWNER_WB_INDEX] ? wb_shadow_r : wb_active_r));
    end
  end

  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_output
    always_comb begin
      if (started_r && rst_n_r) begin
        output_bank : assert (out_active[k] == (commit_r[k] ? out_shadow_r[k] : out_active_r[k]));
      end
    end
  end

  // Check that a layer is copied by its shadow owner, else released by its active owner
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    owner_e shadow_owner;
    owner_e active_owner;
    logic   copied;
    logic   released;

    assign shadow_owner = layer_committed_r[l].owner;
    assign active_owner = layer_active_r[l].owner;
    assign copied = (shadow_owner != OWNER_NONE) && commit_r[shadow_owner];
    assign released = !copied && (active_owner != OWNER_NONE) && commit_r[active_owner];

    always_comb begin
      if (started_r && rst_n_r) begin
        if (copied) begin
          layer_copied : assert (layer_active[l] == layer_committed_r[l]);
        end else if (released) begin
          layer_released :
          assert (layer_active[l] == {OWNER_NONE, layer_active_r[l][$bits(layer_cfg_t)-3:0]});
        end else begin
          layer_kept : assert (layer_active[l] == layer_active_r[l]);
        end
      end
    end
  end

  // Commit only with GO pending and a ready, good verdict
  always_comb begin
    if (i_rst_n) begin
      go_pending : assert (go == pending_r);
      commit_needs_good : assert ((commit & ~(pending_r &{NUM_OWNERS{i_ready}} & i_good)) == '0);
      reject_needs_bad : assert ((reject & ~(pending_r &{NUM_OWNERS{i_ready}} & ~i_good)) == '0);
    end
  end

  // Decide a pending GO at every commit point with a ready verdict
  always_comb begin
    if (i_rst_n && COMMIT_POINTS) begin
      decided_at_point : assert ((commit | reject) == (pending_r & point & {NUM_OWNERS{i_ready}}));
    end
  end

endmodule
