// Memory side testbench top

module tb_memory
  import mdp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Layer bank writes: one field of one layer per cycle
    input logic        i_cfg_we,
    input logic [ 1:0] i_cfg_layer,
    input logic [ 4:0] i_cfg_field,
    input logic [31:0] i_cfg_value,

    input logic [NUM_LAYERS-1:0] i_layer_start,
    input logic [NUM_LAYERS-1:0] i_layer_field,
    input logic [ AXI_QOS_W-1:0] i_qos_normal,
    input logic [ AXI_QOS_W-1:0] i_qos_urgent,

    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic [ AXI_QOS_W-1:0] o_arqos,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready,

    output logic [NUM_LAYERS-1:0] o_layer_hit,
    output logic [NUM_LAYERS-1:0] o_bus_error,
    output logic [NUM_PLANES-1:0] o_starved,
    output logic [NUM_LAYERS-1:0] o_layer_starved,
    output logic                  o_urgent,
    output logic [NUM_PLANES-1:0] o_plane_urgent,
    output logic [NUM_PLANES*$clog2(PBUF_WORDS+1)-1:0] o_plane_free,

    output logic [                 NUM_PLANES-1:0] o_pb_valid,
    output logic [           PBUF_GRANT_WORDS-1:0] o_pb_wvalid,
    output logic [PBUF_GRANT_WORDS*AXI_DATA_W-1:0] o_pb_data,
    input  logic [                 NUM_PLANES-1:0] i_pb_room
);

  localparam int unsigned PLANE_W = $clog2(NUM_PLANES);
  localparam int unsigned FREE_W = $clog2(PBUF_WORDS + 1);

  layer_cfg_t [      NUM_LAYERS-1:0]                 cfg_r;

  logic       [      NUM_PLANES-1:0]                 plane_request;
  logic       [      NUM_PLANES-1:0]                 plane_urgent;
  logic       [      NUM_PLANES-1:0][    FREE_W-1:0] plane_free;
  logic       [      NUM_PLANES-1:0]                 plane_active;
  logic                                              stage_ready;
  logic                                              issue_valid;
  logic       [         PLANE_W-1:0]                 issue_plane;
  logic       [                 2:0]                 issue_beats;
  logic                                              beat_valid;
  logic       [         PLANE_W-1:0]                 beat_plane;
  logic       [      AXI_DATA_W-1:0]                 beat_data;
  logic                                              beat_publish;
  logic       [                 2:0]                 beat_burst;
  logic       [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] pb_data;

  // Walk fields 21 to 24 are plane 0's, 25 to 28 plane 1's
  logic walk_plane;

  assign walk_plane = i_cfg_field >= 5'd25;

  // Write bank fields; everything the pair does not read stays zero
  always_ff @(posedge i_clk) begin
    if (i_cfg_we) begin
      unique case (i_cfg_field)
        5'd0: cfg_r[i_cfg_layer].owner <= owner_e'(i_cfg_value[1:0]);
        5'd1: cfg_r[i_cfg_layer].vis <= i_cfg_value[0];
        5'd2: cfg_r[i_cfg_layer].fmt <= fmt_e'(i_cfg_value[4:0]);
        5'd3: cfg_r[i_cfg_layer].field_fetch <= i_cfg_value[0];
        5'd4: cfg_r[i_cfg_layer].base0 <= i_cfg_value;
        5'd5: cfg_r[i_cfg_layer].base1 <= i_cfg_value;
        5'd6: cfg_r[i_cfg_layer].pitch0 <= i_cfg_value[15:0];
        5'd7: cfg_r[i_cfg_layer].pitch1 <= i_cfg_value[15:0];
        5'd8: cfg_r[i_cfg_layer].crop_x <= i_cfg_value[15:0];
        5'd9: cfg_r[i_cfg_layer].crop_y <= i_cfg_value[15:0];
        5'd10: cfg_r[i_cfg_layer].crop_w <= i_cfg_value[15:0];
        5'd11: cfg_r[i_cfg_layer].crop_h <= i_cfg_value[15:0];
        5'd12: cfg_r[i_cfg_layer].src_x <= i_cfg_value[15:0];
        5'd13: cfg_r[i_cfg_layer].src_y <= i_cfg_value[15:0];
        5'd14: cfg_r[i_cfg_layer].src_w <= i_cfg_value[15:0];
        5'd15: cfg_r[i_cfg_layer].src_h <= i_cfg_value[15:0];
        5'd16, 5'd18: begin
          cfg_r[i_cfg_layer].ring[i_cfg_field[1]].base <= PBUF_SEG_W'(i_cfg_value[5:0]);
          cfg_r[i_cfg_layer].ring[i_cfg_field[1]].size <= PBUF_SEG_W'(i_cfg_value[13:8]);
        end
        5'd17, 5'd19: begin
          cfg_r[i_cfg_layer].ring[i_cfg_field[1]].low <= i_cfg_value[7:0];
          cfg_r[i_cfg_layer].ring[i_cfg_field[1]].high <= i_cfg_value[15:8];
          cfg_r[i_cfg_layer].ring[i_cfg_field[1]].urgent <= i_cfg_value[23:16];
        end
        5'd20: cfg_r[i_cfg_layer].rotation <= rot_e'(i_cfg_value[1:0]);
        5'd21, 5'd25: begin
          cfg_r[i_cfg_layer].walk[walk_plane].strip_first <= i_cfg_value[15:0];
          cfg_r[i_cfg_layer].walk[walk_plane].strips <= i_cfg_value[31:16];
        end
        5'd22, 5'd26: begin
          cfg_r[i_cfg_layer].walk[walk_plane].tile_first <= i_cfg_value[15:0];
          cfg_r[i_cfg_layer].walk[walk_plane].tiles <= i_cfg_value[31:16];
        end
        5'd23, 5'd27: begin
          cfg_r[i_cfg_layer].walk[walk_plane].lines <= i_cfg_value[15:0];
          cfg_r[i_cfg_layer].walk[walk_plane].line_first <= i_cfg_value[16];
        end
        5'd24, 5'd28: begin
          cfg_r[i_cfg_layer].walk[walk_plane].head <= i_cfg_value[5:0];
          cfg_r[i_cfg_layer].walk[walk_plane].tail <= i_cfg_value[13:8];
        end
        5'd31: cfg_r <= '0;
        default: ;
      endcase
    end
  end

  // Pulse the frame start of the owner of each starting layer
  // A layer owned by write-back therefore walks on write-back's start alone.
  logic [NUM_OUTPUTS-1:0] frame_start;
  logic                   wb_start;

  always_comb begin
    frame_start = '0;
    wb_start = 1'b0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (i_layer_start[l]) begin
        unique case (cfg_r[l].owner)
          OWNER_OUT0: frame_start[0] = 1'b1;
          OWNER_OUT1: frame_start[1] = 1'b1;
          OWNER_WB:   wb_start = 1'b1;
          default:    ;
        endcase
      end
    end
  end

  mdp_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer_cfg    (cfg_r),
      .i_layer_start  (i_layer_start),
      .i_layer_field  (i_layer_field),
      .i_frame_start  (frame_start),
      .i_wb_start     (wb_start),
      .i_qos_normal   (i_qos_normal),
      .i_qos_urgent   (i_qos_urgent),
      .o_arid         (o_arid),
      .o_araddr       (o_araddr),
      .o_arlen        (o_arlen),
      .o_arsize       (o_arsize),
      .o_arburst      (o_arburst),
      .o_arlock       (o_arlock),
      .o_arcache      (o_arcache),
      .o_arprot       (o_arprot),
      .o_arqos        (o_arqos),
      .o_arvalid      (o_arvalid),
      .i_arready      (i_arready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (i_rlast),
      .i_rvalid       (i_rvalid),
      .o_rready       (o_rready),
      .o_layer_hit    (o_layer_hit),
      .o_bus_error    (o_bus_error),
      .i_plane_request(plane_request),
      .i_plane_urgent (plane_urgent),
      .i_plane_free   (plane_free),
      .o_plane_active (plane_active),
      .i_stage_ready  (stage_ready),
      .o_issue_valid  (issue_valid),
      .o_issue_plane  (issue_plane),
      .o_issue_beats  (issue_beats),
      .o_beat_valid   (beat_valid),
      .o_beat_plane   (beat_plane),
      .o_beat_data    (beat_data),
      .o_beat_publish (beat_publish),
      .o_beat_burst   (beat_burst)
  );

  mdp_pbuf u_pbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer_cfg    (cfg_r),
      .i_layer_start  (i_layer_start),
      .i_layer_hit    (o_layer_hit),
      .i_layer_field  (i_layer_field),
      .i_plane_active (plane_active),
      .o_plane_request(plane_request),
      .o_plane_urgent (plane_urgent),
      .o_plane_free   (plane_free),
      .o_stage_ready  (stage_ready),
      .i_issue_valid  (issue_valid),
      .i_issue_plane  (issue_plane),
      .i_issue_beats  (issue_beats),
      .i_beat_valid   (beat_valid),
      .i_beat_plane   (beat_plane),
      .i_beat_data    (beat_data),
      .i_beat_publish (beat_publish),
      .i_beat_burst   (beat_burst),
      .o_pb_valid     (o_pb_valid),
      .o_pb_wvalid    (o_pb_wvalid),
      .o_pb_data      (pb_data),
      .i_pb_room      (i_pb_room),
      .o_starved      (o_starved),
      .o_urgent       (o_urgent)
  );

  assign o_pb_data = pb_data;
  assign o_plane_urgent = plane_urgent;
  assign o_plane_free = plane_free;

  mdp_mon_starve u_starve (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_layer_cfg  (cfg_r),
      .i_layer_start(i_layer_start),
      .i_layer_hit  (o_layer_hit),
      .i_pb_valid   (o_pb_valid),
      .i_pb_wvalid  (o_pb_wvalid),
      .i_starved    (o_starved),
      .o_starved    (o_layer_starved)
  );

  // Interface between the two units
  // The free space that the ring reports already counts the reservation in
  // flight, so a reservation must fit the space reported when it was picked.
  logic [NUM_PLANES-1:0][FREE_W-1:0] plane_free_r;

  always_ff @(posedge i_clk) begin
    plane_free_r <= plane_free;
  end

  issue_fits_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> 32'(issue_beats) <= 32'(plane_free_r[issue_plane]));

  rready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rready && !o_arvalid);

endmodule
