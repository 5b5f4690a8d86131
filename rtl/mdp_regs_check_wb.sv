// Checker rules of write-back

module mdp_regs_check_wb
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_sum,
    input  logic                         i_compare,
    // Only the fields that name the source and size the frame are checked
    // verilator lint_off UNUSEDSIGNAL
    input  wb_cfg_t                      i_cfg,
    input  out_cfg_t   [NUM_OUTPUTS-1:0] i_out_shadow,
    input  out_cfg_t   [NUM_OUTPUTS-1:0] i_out_active,
    input  layer_cfg_t [ NUM_LAYERS-1:0] i_layer_shadow,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [NUM_OUTPUTS-1:0] i_out_go,
    output logic       [     RULE_W-1:0] o_fail
);

  localparam int unsigned ROW_W = COORD_W + 3;

  logic source_ok_r;
  logic [COORD_W-1:0] source_w_r;
  logic [COORD_W-1:0] source_h_r;
  logic format_ok_r;
  logic two_plane_r;
  logic [ROW_W-1:0] row0_r;
  logic [ROW_W-1:0] row1_r;

  // Resolve the source
  // An output source is judged on the bank that its next commit would make
  // active: the shadow bank when its GO is pending, else the active bank.
  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      source_ok_r <= 1'b0;
      source_w_r  <= '0;
      source_h_r  <= '0;
      case (i_cfg.src)
        WB_SRC_BLEND0, WB_SRC_BLEND1: begin
          for (int k = 0; k < NUM_OUTPUTS; k++) begin
            if (3'(i_cfg.src) == 3'(k)) begin
              if (i_out_go[k]) begin
                source_ok_r <= i_out_shadow[k].port.enable;
                source_w_r  <= i_out_shadow[k].port.hact;
                source_h_r  <= i_out_shadow[k].port.vact;
              end else begin
                source_ok_r <= i_out_active[k].port.enable;
                source_w_r  <= i_out_active[k].port.hact;
                source_h_r  <= i_out_active[k].port.vact;
              end
            end
          end
        end
        WB_SRC_LAYER0, WB_SRC_LAYER1, WB_SRC_LAYER2, WB_SRC_LAYER3: begin
          for (int l = 0; l < NUM_LAYERS; l++) begin
            if (3'(i_cfg.src) == 3'(l + 2)) begin
              source_ok_r <= i_layer_shadow[l].owner == OWNER_WB;
              source_w_r  <= i_layer_shadow[l].win_w;
              source_h_r  <= i_layer_shadow[l].win_h;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Find the row size of each plane
  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      format_ok_r <= 1'b1;
      two_plane_r <= 1'b0;
      row1_r <= '0;
      case (i_cfg.fmt)
        FMT_ARGB8888: row0_r <= ROW_W'(i_cfg.out_w) << 2;
        FMT_RGB565: row0_r <= ROW_W'(i_cfg.out_w) << 1;
        FMT_UYVY, FMT_YUY2: row0_r <= (ROW_W'(i_cfg.out_w) + ROW_W'(1)) >> 1 << 2;
        FMT_NV12, FMT_NV21: begin
          two_plane_r <= 1'b1;
          row0_r <= ROW_W'(i_cfg.out_w);
          row1_r <= (ROW_W'(i_cfg.out_w) + ROW_W'(1)) >> 1 << 1;
        end
        FMT_P010: begin
          two_plane_r <= 1'b1;
          row0_r <= ROW_W'(i_cfg.out_w) << 1;
          row1_r <= (ROW_W'(i_cfg.out_w) + ROW_W'(1)) >> 1 << 2;
        end
        default: begin
          format_ok_r <= 1'b0;
          row0_r <= '0;
        end
      endcase
    end
  end

  // Compare
  // The banks cannot change while the checker runs, so this step reads them
  // directly.
  always_ff @(posedge i_clk) begin
    if (i_compare) begin
      o_fail <= '0;
      o_fail[RULE_TIMING] <= !source_ok_r;
      o_fail[RULE_FORMAT] <= !format_ok_r;
      if (i_cfg.scale_en) begin
        o_fail[RULE_SCALE] <= (i_cfg.hstep < STEP_W'(STEP_MIN)) ||
            (i_cfg.hstep > STEP_W'(STEP_MAX)) || (i_cfg.vstep < STEP_W'(STEP_MIN)) ||
            (i_cfg.vstep > STEP_W'(STEP_MAX)) || (i_cfg.out_w > COORD_W'(MAX_LINE_PIXELS)) ||
            (source_w_r > COORD_W'(MAX_LINE_PIXELS));
      end else begin
        o_fail[RULE_SCALE] <= (i_cfg.out_w != source_w_r) || (i_cfg.out_h != source_h_r) ||
            (i_cfg.out_w > COORD_W'(MAX_LINE_PIXELS));
      end
      o_fail[RULE_PITCH] <= (row0_r > ROW_W'(i_cfg.pitch0)) ||
          (two_plane_r && (row1_r > ROW_W'(i_cfg.pitch1)));
      o_fail[RULE_ALIGN] <= format_ok_r &&
          ((i_cfg.base0[4:0] != '0) || (i_cfg.pitch0[4:0] != '0) ||
          (two_plane_r && ((i_cfg.base1[4:0] != '0) || (i_cfg.pitch1[4:0] != '0))));
    end
  end

endmodule
