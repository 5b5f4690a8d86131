// Layer starvation after the prefill

module mdp_mon_starve
  import mdp_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Only the ring thresholds of the layer banks are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_cfg_t [      NUM_LAYERS-1:0] i_layer_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      NUM_LAYERS-1:0] i_layer_start,
    input  logic       [      NUM_LAYERS-1:0] i_layer_hit,
    input  logic       [      NUM_PLANES-1:0] i_pb_valid,
    input  logic       [PBUF_GRANT_WORDS-1:0] i_pb_wvalid,
    input  logic       [      NUM_PLANES-1:0] i_starved,
    output logic       [      NUM_LAYERS-1:0] o_starved
);

  localparam int unsigned LAYER_W = $clog2(NUM_LAYERS);
  localparam int unsigned THRESH_WORDS = PBUF_THRESH_UNIT / AXI_BEAT_BYTES;
  localparam int unsigned TAKEN_W = $clog2((1 << PBUF_THRESH_W) * THRESH_WORDS + PBUF_GRANT_WORDS);

  localparam logic [NUM_PLANES-1:0][LAYER_W-1:0] PLANE_LAYER = {
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V1),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_V0),
    LAYER_W'(LAYER_G1),
    LAYER_W'(LAYER_G0)
  };
  localparam logic [NUM_PLANES-1:0] PLANE_CHROMA = 6'b101000;

  logic [NUM_PLANES-1:0]                    restart;
  logic [NUM_PLANES-1:0][PBUF_THRESH_W-1:0] low_r;
  logic [NUM_PLANES-1:0][      TAKEN_W-1:0] pushed;
  logic [NUM_PLANES-1:0][      TAKEN_W-1:0] prefill;
  logic [NUM_PLANES-1:0][      TAKEN_W-1:0] taken_r;
  logic [NUM_PLANES-1:0]                    fed_r;
  logic [NUM_PLANES-1:0]                    starved;
  logic [NUM_LAYERS-1:0]                    layer_starved_r;

  // Count the words pushed to each plane's consumer since its layer's start or hit
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      restart[p] = i_layer_start[PLANE_LAYER[p]] || i_layer_hit[PLANE_LAYER[p]];
      pushed[p]  = i_pb_valid[p] ? TAKEN_W'($countones(i_pb_wvalid)) : '0;
      prefill[p] = TAKEN_W'(low_r[p]) * TAKEN_W'(THRESH_WORDS);
    end
  end

  // Take LOW at the layer's start with the rest of its frame settings
  // A commit that changes only the thresholds starts no frame, so the running
  // frame keeps the LOW of its start, as its ring does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (i_layer_start[PLANE_LAYER[p]]) begin
          low_r[p] <= i_layer_cfg[PLANE_LAYER[p]].ring[PLANE_CHROMA[p]].low;
        end
      end
    end
  end

  // The count stops at the end of the prefill, so it stays below LOW plus a grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      fed_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        taken_r[p] <= (restart[p] || fed_r[p]) ? '0 : taken_r[p] + pushed[p];
        fed_r[p] <= !restart[p] && (fed_r[p] || ((taken_r[p] != '0) && (taken_r[p] >= prefill[p])));
      end
    end
  end

  assign starved = i_starved & fed_r;

  // A layer is starved while any of its planes is
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_starved_r <= '0;
    end else begin
      layer_starved_r <= '0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (starved[p]) begin
          layer_starved_r[PLANE_LAYER[p]] <= 1'b1;
        end
      end
    end
  end

  assign o_starved = layer_starved_r;

  starve_pushes_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_pb_valid));

  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_check
    starve_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(taken_r[p]) <= (1 << PBUF_THRESH_W) * THRESH_WORDS + PBUF_GRANT_WORDS);

    // A restart ends a starved run in the buffer as well
    starve_run_ends_at_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) restart[p] |=> !i_starved[p]);
  end

endmodule
