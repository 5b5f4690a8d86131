// Shadow and active banks

module mdp_regs_bank
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_write,
    input  dec_kind_e                    i_write_kind,
    input  logic       [            1:0] i_write_unit,
    input  logic       [  REG_IDX_W-1:0] i_write_index,
    input  logic       [ APB_DATA_W-1:0] i_word,
    input  dec_kind_e                    i_read_kind,
    input  logic       [            1:0] i_read_unit,
    input  logic       [  REG_IDX_W-1:0] i_read_index,
    output logic       [ APB_DATA_W-1:0] o_read_word,
    input  logic       [ NUM_OWNERS-1:0] i_commit,
    input  derived_t   [ NUM_LAYERS-1:0] i_derived,
    output out_cfg_t   [NUM_OUTPUTS-1:0] o_out_shadow,
    output layer_cfg_t [ NUM_LAYERS-1:0] o_layer_shadow,
    output wb_cfg_t                      o_wb_shadow,
    output out_cfg_t   [NUM_OUTPUTS-1:0] o_out_active,
    output layer_cfg_t [ NUM_LAYERS-1:0] o_layer_active,
    output wb_cfg_t                      o_wb_active,
    output logic       [ NUM_LAYERS-1:0] o_layer_change
);

  out_cfg_t [NUM_OUTPUTS-1:0] out_shadow_r;
  out_cfg_t [NUM_OUTPUTS-1:0] out_active_r;
  layer_cfg_t [NUM_LAYERS-1:0] layer_shadow_r;
  layer_cfg_t [NUM_LAYERS-1:0] layer_active_r;
  wb_cfg_t wb_shadow_r;
  wb_cfg_t wb_active_r;
  logic [NUM_OWNERS:0] commit_by_owner;
  logic [NUM_LAYERS-1:0] layer_copy;
  logic [NUM_LAYERS-1:0] layer_release;

  // Write the output shadows
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_out
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_shadow_r[k] <= out_reset();
      end else if (i_write && (i_write_kind == DEC_OUT) && (i_write_unit == 2'(k))) begin
        out_shadow_r[k] <= out_write(out_shadow_r[k], i_write_index, i_word);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_active_r[k] <= out_reset();
      end else if (i_commit[k]) begin
        out_active_r[k] <= out_shadow_r[k];
      end
    end
  end

  // Write the write-back shadow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_shadow_r <= wb_reset();
    end else if (i_write && (i_write_kind == DEC_WB)) begin
      wb_shadow_r <= wb_write(wb_shadow_r, i_write_index, i_word);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_active_r <= wb_reset();
    end else if (i_commit[OWNER_WB_INDEX]) begin
      wb_active_r <= wb_shadow_r;
    end
  end

  // Commit or release each layer
  // A layer is copied by the commit of its shadow owner and released by the
  // commit of an active owner that no longer names it.
  assign commit_by_owner = {1'b0, i_commit};

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    layer_cfg_t shadow;
    layer_cfg_t committed;
    owner_e active_owner;
    ring_cfg_t [1:0] active_ring;
    fmt_e active_fmt;
    logic rings_differ;
    assign shadow = layer_shadow_r[l];
    assign active_owner = layer_active_r[l].owner;
    assign active_ring = layer_active_r[l].ring;
    assign active_fmt = layer_active_r[l].fmt;

    // Take the registers and the checker's derived values
    always_comb begin
      committed = shadow;
      committed.vis = i_derived[l].vis;
      committed.vis_x0 = i_derived[l].vis_x0;
      committed.vis_x1 = i_derived[l].vis_x1;
      committed.vis_y0 = i_derived[l].vis_y0;
      committed.vis_y1 = i_derived[l].vis_y1;
      committed.src_x = i_derived[l].src_x;
      committed.src_y = i_derived[l].src_y;
      committed.src_w = i_derived[l].src_w;
      committed.src_h = i_derived[l].src_h;
      committed.src_hphase = i_derived[l].src_hphase;
      committed.src_vphase = i_derived[l].src_vphase;
      committed.vcrop_x = i_derived[l].vcrop_x;
      committed.vcrop_y = i_derived[l].vcrop_y;
      committed.vcrop_w = i_derived[l].vcrop_w;
      committed.vcrop_h = i_derived[l].vcrop_h;
      committed.walk = i_derived[l].walk;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        layer_shadow_r[l] <= layer_reset();
      end else if (i_write && (i_write_kind == DEC_LAYER) && (i_write_unit == 2'(l))) begin
        layer_shadow_r[l] <= layer_write(layer_shadow_r[l], i_write_index, i_word, l >= LAYER_V0);
      end
    end

    assign layer_copy[l] = commit_by_owner[shadow.owner];
    assign layer_release[l] = commit_by_owner[active_owner] && (shadow.owner != active_owner);
    assign rings_differ = (shadow.ring[0].base != active_ring[0].base) ||
        (shadow.ring[0].size != active_ring[0].size) ||
        (shadow.ring[1].base != active_ring[1].base) ||
        (shadow.ring[1].size != active_ring[1].size) ||
        (fmt_two_plane(
        shadow.fmt
    ) != fmt_two_plane(
        active_fmt
    ));
    assign o_layer_change[l] = layer_release[l] ||
        (layer_copy[l] && ((shadow.owner != active_owner) || rings_differ));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        layer_active_r[l] <= layer_reset();
      end else if (layer_copy[l]) begin
        layer_active_r[l] <= committed;
      end else if (layer_release[l]) begin
        layer_active_r[l].owner <= OWNER_NONE;
      end
    end
  end

  // Read a shadow register
  always_comb begin
    case (i_read_kind)
      DEC_OUT: o_read_word = out_read(out_shadow_r[i_read_unit[0]], i_read_index);
      DEC_LAYER: o_read_word = layer_read(layer_shadow_r[i_read_unit], i_read_index);
      DEC_WB: o_read_word = wb_read(wb_shadow_r, i_read_index);
      default: o_read_word = '0;
    endcase
  end

  assign o_out_shadow = out_shadow_r;
  assign o_layer_shadow = layer_shadow_r;
  assign o_wb_shadow = wb_shadow_r;
  assign o_out_active = out_active_r;
  assign o_layer_active = layer_active_r;
  assign o_wb_active = wb_active_r;

  bank_copy_and_release_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (layer_copy & layer_release) == '0);

  // Change an active bank only at its owner's commit, to the shadow before it
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_out_check
    bank_output_at_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> out_active_r[k] == $past(
        i_commit[k] ? out_shadow_r[k] : out_active_r[k]
    ));
  end

  bank_wb_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> wb_active_r == $past(
      i_commit[OWNER_WB_INDEX] ? wb_shadow_r : wb_active_r
  ));

`ifndef SYNTHESIS
  // Copy a layer at its shadow owner's commit, else release it at its active owner's
  // Register the expected value rather than take $past of it, since the
  // $past of this combinational value fails in Verilator on cycles where the
  // registered copy shows the bank to be right.
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer_check
    layer_cfg_t released;
    layer_cfg_t expected;
    layer_cfg_t expected_r;

    always_comb begin
      released = layer_active_r[l];
      released.owner = OWNER_NONE;
      if (commit_by_owner[layer_shadow_r[l].owner]) begin
        expected = g_layer[l].committed;
      end else if (commit_by_owner[layer_active_r[l].owner]) begin
        expected = released;
      end else begin
        expected = layer_active_r[l];
      end
    end

    always_ff @(posedge i_clk) begin
      expected_r <= expected;
    end

    bank_layer_at_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> layer_active_r[l] == expected_r);
  end
`endif

endmodule
