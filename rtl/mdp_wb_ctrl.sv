// Write-back frame control

module mdp_wb_ctrl
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  wb_cfg_t                       i_cfg,
    // Only the enable, interlace and size of an output are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_cfg_t    [NUM_OUTPUTS-1:0] i_out_cfg,
    input  layer_cfg_t  [ NUM_LAYERS-1:0] i_layer_cfg,
    input  scoef_wr_t                     i_scoef_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_copy_busy,
    input  logic        [NUM_OUTPUTS-1:0] i_frame_start,
    input  logic        [NUM_OUTPUTS-1:0] i_frame_field,
    input  logic                          i_start,
    input  logic                          i_src_eof,
    input  logic                          i_overflow,
    input  logic                          i_bus_error,
    input  logic                          i_pack_done,
    input  logic                          i_fifo_empty,
    input  logic                          i_axi_idle,
    input  logic                          i_words_owed,
    output wb_cfg_t                       o_cfg,
    output logic                          o_copy,
    output logic                          o_interlaced,
    output logic        [    COORD_W-1:0] o_src_w,
    output logic        [    COORD_W-1:0] o_src_h,
    output logic        [    COORD_W-1:0] o_w,
    output logic        [    COORD_W-1:0] o_h,
    output logic signed [    PHASE_W-1:0] o_vphase1,
    output logic                          o_clear,
    output logic                          o_capture,
    output logic                          o_drop,
    output logic                          o_alloc_en,
    output logic                          o_issue_en,
    output logic                          o_flush,
    output logic                          o_busy,
    output logic                          o_done,
    output logic                          o_overflow,
    output logic                          o_error,
    output logic                          o_skip
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_WAIT_FIELD1,
    S_DRAIN,
    S_ABANDON
  } state_e;

  localparam logic [COORD_W-1:0] MAX_W = COORD_W'(WB_MAX_WIDTH);

  state_e                    state_r;
  state_e                    state_nxt;
  logic                      field_r;
  logic                      empty_r;
  logic                      latest_copy_r;
  wb_cfg_t                   cfg_r;
  logic                      copy_r;
  logic                      interlaced_r;
  logic        [COORD_W-1:0] src_w_r;
  logic        [COORD_W-1:0] src_h_r;
  logic        [COORD_W-1:0] w_r;
  logic        [COORD_W-1:0] h_r;
  logic signed [PHASE_W-1:0] vphase1_r;

  logic                      from_blend;
  logic                      source_ok;
  logic                      start0;
  logic                      start1;
  logic                      frame_in;
  logic                      interlaced_in;
  logic        [COORD_W-1:0] src_w_in;
  logic        [COORD_W-1:0] src_h_in;
  logic        [COORD_W-1:0] w_in;
  logic        [COORD_W-1:0] h_in;
  logic                      accept;
  logic                      field_ends;
  logic                      frame_ends;
  logic                      cut;
  logic                      resume;
  logic                      skip_nxt;
  logic                      overflow_nxt;
  logic                      error_nxt;
  logic                      done_nxt;
  logic                      flush_nxt;

  // Follow the coefficient copies
  // i_copy_busy covers a copy from the cycle after its commit to its last
  // write, so a frame is never accepted in the middle of one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_copy_r <= 1'b0;
    end else if (i_scoef_wr.we) begin
      latest_copy_r <= i_scoef_wr.bank;
    end
  end

  // Find the source's starts and size
  // A layer owned by write-back sits in an area that is its own window.
  always_comb begin
    from_blend = 1'b1;
    source_ok = 1'b0;
    start0 = 1'b0;
    start1 = 1'b0;
    frame_in = 1'b1;
    interlaced_in = 1'b0;
    src_w_in = '0;
    src_h_in = '0;
    case (i_cfg.src)
      WB_SRC_BLEND0, WB_SRC_BLEND1: begin
        for (int k = 0; k < NUM_OUTPUTS; k++) begin
          if (3'(i_cfg.src) == 3'(k)) begin
            source_ok = i_out_cfg[k].port.enable;
            start0 = i_frame_start[k] && !i_frame_field[k];
            start1 = i_frame_start[k] && i_frame_field[k];
            interlaced_in = i_out_cfg[k].port.interlaced;
            src_w_in = i_out_cfg[k].port.hact;
            src_h_in = i_out_cfg[k].port.vact;
          end
        end
      end
      default: begin
        from_blend = 1'b0;
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (3'(i_cfg.src) == 3'(l + 2)) begin
            source_ok = i_layer_cfg[l].owner == OWNER_WB;
            start0 = i_start;
            frame_in = i_layer_cfg[l].vis;
            src_w_in = i_layer_cfg[l].vis ? i_layer_cfg[l].vis_x1 - i_layer_cfg[l].vis_x0 : '0;
            src_h_in = i_layer_cfg[l].vis ? i_layer_cfg[l].vis_y1 - i_layer_cfg[l].vis_y0 : '0;
          end
        end
      end
    endcase
  end

  // Size the written frame
  always_comb begin
    w_in = (i_cfg.out_w < MAX_W) ? i_cfg.out_w : MAX_W;
    h_in = i_cfg.out_h;
    if (!i_cfg.scale_en) begin
      w_in = (src_w_in < w_in) ? src_w_in : w_in;
      h_in = (src_h_in < h_in) ? src_h_in : h_in;
    end
  end

  // Decide the frame's next step
  // The field end seen in a cycle counts before a start in the same cycle.
  assign accept = !o_busy && start0 && i_cfg.enable && source_ok && !i_copy_busy;
  assign field_ends = (state_r == S_RUN) && i_src_eof;
  assign frame_ends = field_ends && !(interlaced_r && !field_r);
  assign resume = start1 && from_blend && !start0 &&
      ((state_r == S_WAIT_FIELD1) || (field_ends && !frame_ends));

  always_comb begin
    state_nxt = state_r;
    cut = 1'b0;
    skip_nxt = 1'b0;
    overflow_nxt = 1'b0;
    error_nxt = 1'b0;
    done_nxt = 1'b0;
    flush_nxt = 1'b0;
    case (state_r)
      S_IDLE: begin
        if (accept) begin
          state_nxt = frame_in ? S_RUN : S_DRAIN;
        end
        // Skip a start in the done event's cycle, since write-back still reads busy then.
        skip_nxt = start0 && o_done;
      end
      S_RUN, S_WAIT_FIELD1: begin
        if (frame_ends) begin
          state_nxt = S_DRAIN;
        end else if (field_ends) begin
          state_nxt = S_WAIT_FIELD1;
        end
        if (start0) begin
          cut = !frame_ends;
          skip_nxt = 1'b1;
        end else if (start1 && from_blend) begin
          if (resume) begin
            state_nxt = S_RUN;
          end else if ((state_r == S_RUN) && !field_r && !field_ends) begin
            cut = 1'b1;
            skip_nxt = 1'b1;
          end
        end
        if (i_bus_error) begin
          error_nxt = 1'b1;
          state_nxt = S_ABANDON;
        end else if (i_overflow && (state_r == S_RUN)) begin
          overflow_nxt = 1'b1;
          state_nxt = S_ABANDON;
        end else if (cut) begin
          state_nxt = S_ABANDON;
        end
      end
      S_DRAIN: begin
        skip_nxt = start0;
        if (i_bus_error) begin
          error_nxt = 1'b1;
          state_nxt = S_ABANDON;
        end else if ((empty_r || i_pack_done) && i_fifo_empty && i_axi_idle) begin
          done_nxt  = 1'b1;
          state_nxt = S_IDLE;
        end
      end
      S_ABANDON: begin
        skip_nxt = start0;
        if (i_axi_idle && !i_words_owed) begin
          flush_nxt = 1'b1;
          state_nxt = S_IDLE;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      field_r    <= 1'b0;
      o_clear    <= 1'b0;
      o_flush    <= 1'b0;
      o_done     <= 1'b0;
      o_overflow <= 1'b0;
      o_error    <= 1'b0;
      o_skip     <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      o_clear    <= accept;
      o_flush    <= flush_nxt;
      o_done     <= done_nxt;
      o_overflow <= overflow_nxt;
      o_error    <= error_nxt;
      o_skip     <= skip_nxt;
      if (accept) begin
        field_r <= 1'b0;
      end else if (resume && (state_nxt == S_RUN)) begin
        field_r <= 1'b1;
      end
    end
  end

  // Latch the frame's settings
  always_ff @(posedge i_clk) begin
    if (accept) begin
      cfg_r        <= i_cfg;
      copy_r       <= latest_copy_r;
      interlaced_r <= interlaced_in;
      src_w_r      <= src_w_in;
      src_h_r      <= src_h_in;
      w_r          <= w_in;
      h_r          <= h_in;
      empty_r      <= (w_in == '0) || (h_in == '0) || !frame_in;
      vphase1_r    <= i_cfg.vphase + PHASE_W'(i_cfg.vstep >> 1) - PHASE_W'(1 << (STEP_FRAC_W - 1));
    end
  end

  assign o_cfg = cfg_r;
  assign o_copy = copy_r;
  assign o_interlaced = interlaced_r;
  assign o_src_w = src_w_r;
  assign o_src_h = src_h_r;
  assign o_w = w_r;
  assign o_h = h_r;
  assign o_vphase1 = vphase1_r;

  // Steer the datapath
  assign o_capture = state_r == S_RUN;
  assign o_drop = empty_r;
  // Nothing left from an abandoned frame may reach the FIFO before the clear
  assign o_alloc_en = ((state_r == S_RUN) || (state_r == S_WAIT_FIELD1) || (state_r == S_DRAIN)) &&
      !o_clear;
  assign o_issue_en = o_alloc_en;
  // Busy falls with the done event, so a commit never comes ahead of it
  assign o_busy = (state_r != S_IDLE) || o_done;

  // The frame starts only from idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> state_r == S_RUN ||
      state_r == S_DRAIN);

  // Every coefficient write lies within a copy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scoef_wr.we |-> i_copy_busy);

endmodule
