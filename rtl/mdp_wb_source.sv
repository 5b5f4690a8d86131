// Write-back source selection and input buffer

module mdp_wb_source
  import mdp_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_capture,
    input  logic                      i_drop,
    input  wb_src_e                   i_src,
    input  logic    [NUM_OUTPUTS-1:0] i_blend_valid,
    input  logic    [NUM_OUTPUTS-1:0] i_blend_ready,
    input  beat_t   [NUM_OUTPUTS-1:0] i_blend_beat,
    input  logic    [ NUM_LAYERS-1:0] i_layer_valid,
    input  beat_t   [ NUM_LAYERS-1:0] i_layer_beat,
    output logic    [ NUM_LAYERS-1:0] o_layer_ready,
    output logic                      o_valid,
    input  logic                      i_ready,
    output beat_t                     o_beat,
    output logic                      o_eof,
    output logic                      o_overflow
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [LEVEL_W-1:0] ROOM_LEVEL = LEVEL_W'(DEPTH - 2);

  logic                from_layer;
  logic                room;
  logic                take;
  beat_t               take_beat;
  logic                seen_r;
  logic                seen_drop_r;
  logic                seen_layer_r;
  beat_t               seen_beat_r;
  logic                push;
  logic                fifo_ready;
  logic  [LEVEL_W-1:0] level;

  // Observe the blender or take from the layer
  // A layer is offered room for one beat more than the FIFO takes in this
  // cycle, because the beat it hands over lands in the FIFO a cycle later.
  assign from_layer = (i_src != WB_SRC_BLEND0) && (i_src != WB_SRC_BLEND1);
  assign room = i_drop || (level <= ROOM_LEVEL);

  always_comb begin
    o_layer_ready = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      o_layer_ready[l] = i_rst_n && i_capture && room && (3'(i_src) == 3'(l + 2));
    end
  end

  always_comb begin
    take = 1'b0;
    take_beat = i_blend_beat[0];
    case (i_src)
      WB_SRC_BLEND0: begin
        take = i_blend_valid[0] && i_blend_ready[0];
        take_beat = i_blend_beat[0];
      end
      WB_SRC_BLEND1: begin
        take = i_blend_valid[1] && i_blend_ready[1];
        take_beat = i_blend_beat[1];
      end
      default: begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (3'(i_src) == 3'(l + 2)) begin
            take = i_layer_valid[l] && o_layer_ready[l];
            take_beat = i_layer_beat[l];
          end
        end
      end
    endcase
  end

  // Register the beat seen
  // Capture starts in the clear cycle, so the clear leaves the beat seen alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else begin
      seen_r <= take && i_capture;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      seen_beat_r  <= take_beat;
      seen_drop_r  <= i_drop;
      seen_layer_r <= from_layer;
    end
  end

  // Buffer the beats
  assign push = seen_r && !seen_drop_r;

  mdp_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_clear),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (seen_beat_r),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat),
      .o_level(level)
  );

  // Report the field end and a beat that found no room
  assign o_eof = seen_r && seen_beat_r.eof;
  assign o_overflow = push && !fifo_ready;

  // A layer beat always finds room
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) push && seen_layer_r |-> fifo_ready);

endmodule
