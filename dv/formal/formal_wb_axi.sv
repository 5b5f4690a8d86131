// Write-back AXI write master

module formal_wb_axi
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
#(
    parameter bit STRAY_B = 1'b0
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_issue_en,
    input logic      [                15:0] i_idle_cycles,
    input logic      [       AXI_QOS_W-1:0] i_qos,
    input logic                             i_burst_valid,
    input wb_burst_t                        i_burst,
    input logic                             i_word_valid,
    input wb_word_t                         i_word,
    input logic                             i_awready,
    input logic                             i_wready,
    input logic      [        AXI_ID_W-1:0] i_bid,
    input logic      [                 1:0] i_bresp,
    input logic                             i_bvalid,
    // Counts of the master, connected by the script
    input logic      [WB_OUTSTANDING_W-1:0] i_state_outstanding,
    input logic      [WB_OUTSTANDING_W-1:0] i_state_written,
    input logic      [WB_OUTSTANDING_W-1:0] i_state_early
);

  localparam logic [WB_OUTSTANDING_W-1:0] MAX_WRITES = WB_OUTSTANDING_W'(WB_MAX_WRITES);

  logic                               o_burst_ready;
  logic                               o_release;
  logic        [ WB_BEAT_INDEX_W-1:0] o_release_len;
  logic                               o_word_ready;
  logic        [        AXI_ID_W-1:0] o_awid;
  logic        [      AXI_ADDR_W-1:0] o_awaddr;
  logic        [       AXI_LEN_W-1:0] o_awlen;
  logic        [                 2:0] o_awsize;
  logic        [                 1:0] o_awburst;
  logic                               o_awlock;
  logic        [                 3:0] o_awcache;
  logic        [                 2:0] o_awprot;
  logic        [       AXI_QOS_W-1:0] o_awqos;
  logic                               o_awvalid;
  logic        [      AXI_DATA_W-1:0] o_wdata;
  logic        [      AXI_STRB_W-1:0] o_wstrb;
  logic                               o_wlast;
  logic                               o_wvalid;
  logic                               o_bready;
  logic                               o_error;
  logic                               o_idle;

  logic                               started_r = 1'b0;
  logic                               aw_done;
  logic                               w_done;
  logic                               b_done;
  logic        [WB_OUTSTANDING_W-1:0] writes_r;
  logic        [  WB_OUTSTANDING_W:0] unsent_r;
  logic signed [WB_OUTSTANDING_W+1:0] sent_r;
  logic                               last_done;
  logic                               early;
  logic                               aw_stall_r;
  logic                               w_stall_r;
  logic                               word_stall_r;
  logic        [      AXI_ADDR_W-1:0] awaddr_r;
  logic        [       AXI_LEN_W-1:0] awlen_r;
  logic        [       AXI_QOS_W-1:0] awqos_r;
  wb_word_t                           word_r;
  logic                               taken_r;
  wb_burst_t                          taken_burst_r;
  logic        [                15:0] gap_r;

  mdp_wb_axi u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_en   (i_issue_en),
      .i_idle_cycles(i_idle_cycles),
      .i_qos        (i_qos),
      .i_burst_valid(i_burst_valid),
      .o_burst_ready(o_burst_ready),
      .i_burst      (i_burst),
      .o_release    (o_release),
      .o_release_len(o_release_len),
      .i_word_valid (i_word_valid),
      .o_word_ready (o_word_ready),
      .i_word       (i_word),
      .o_awid       (o_awid),
      .o_awaddr     (o_awaddr),
      .o_awlen      (o_awlen),
      .o_awsize     (o_awsize),
      .o_awburst    (o_awburst),
      .o_awlock     (o_awlock),
      .o_awcache    (o_awcache),
      .o_awprot     (o_awprot),
      .o_awqos      (o_awqos),
      .o_awvalid    (o_awvalid),
      .i_awready    (i_awready),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .i_bvalid     (i_bvalid),
      .o_bready     (o_bready),
      .o_error      (o_error),
      .o_idle       (o_idle)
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

  // Hold a word until it is taken, and keep the gap setting between bursts
  always_ff @(posedge i_clk) begin
    word_stall_r <= i_rst_n && i_word_valid && !o_word_ready;
    word_r <= i_word;
  end

  always_comb begin
    if (word_stall_r) begin
      assume (i_word_valid && i_word == word_r);
    end
  end

  // Present a last word only for a burst past its AW handshake
  always_comb begin
    if (started_r && i_rst_n && i_word_valid && i_word.last) begin
      assume (unsent_r != '0);
    end
  end

  // Respond only to written bursts unless stray and early responses are checked
  always_comb begin
    if (!STRAY_B && started_r) begin
      assume (!i_bvalid || (writes_r != '0 && sent_r > 0));
    end
  end

  assign aw_done   = o_awvalid && i_awready;
  assign w_done    = o_wvalid && i_wready;
  assign last_done = w_done && o_wlast;
  assign b_done    = i_bvalid && o_bready && (writes_r != '0);

  // A response is early when no more last beats have gone than responses
  assign early     = b_done && (sent_r <= 0);

  // Count writes from the AW handshake to the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_r <= '0;
    end else begin
      writes_r <= writes_r + WB_OUTSTANDING_W'(aw_done) - WB_OUTSTANDING_W'(b_done);
    end
  end

  // Count bursts still to send their last beat, and last beats ahead of responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
      sent_r   <= '0;
    end else begin
      unsent_r <= unsent_r + (WB_OUTSTANDING_W + 1)'(aw_done) - (WB_OUTSTANDING_W + 1)'(last_done);
      sent_r   <= sent_r + (WB_OUTSTANDING_W + 2)'(last_done) - (WB_OUTSTANDING_W + 2)'(b_done);
    end
  end

  // Remember stalled channels and the burst taken
  always_ff @(posedge i_clk) begin
    aw_stall_r <= i_rst_n && o_awvalid && !i_awready;
    w_stall_r  <= i_rst_n && o_wvalid && !i_wready;
    awaddr_r   <= o_awaddr;
    awlen_r    <= o_awlen;
    awqos_r    <= o_awqos;
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (o_burst_ready) begin
      taken_r       <= 1'b1;
      taken_burst_r <= i_burst;
    end else if (aw_done) begin
      taken_r <= 1'b0;
    end
  end

  // Time the gap after each last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (w_done && o_wlast) begin
      gap_r <= i_idle_cycles;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  // Reset idles every channel
  reset_idle :
  assert property (@(posedge i_clk) i_rst_n || (!o_awvalid && !o_wvalid && !o_bready));

  // At most 64 writes outstanding
  writes_within_limit :
  assert property (@(posedge i_clk) !i_rst_n || writes_r + WB_OUTSTANDING_W'(o_awvalid) <= MAX_WRITES);

  // AW and W hold while stalled
  aw_held :
  assert property (@(posedge i_clk) !i_rst_n || !aw_stall_r ||
      (o_awvalid && o_awaddr == awaddr_r && o_awlen == awlen_r && o_awqos == awqos_r));

  w_held :
  assert property (@(posedge i_clk) !i_rst_n || !w_stall_r ||
      (o_wvalid && {o_wdata, o_wstrb, o_wlast} == word_r));

  // AW carries the burst taken, and its words are released at the handshake
  aw_is_burst_taken :
  assert property (@(posedge i_clk) !i_rst_n || !o_awvalid || (taken_r &&
      o_awaddr == {taken_burst_r.addr, 5'd0} && o_awlen == AXI_LEN_W'(taken_burst_r.len)));

  burst_taken_once :
  assert property (@(posedge i_clk) !i_rst_n || !o_burst_ready || !taken_r || aw_done);

  release_at_aw :
  assert property (@(posedge i_clk) !i_rst_n ||
      (o_release == aw_done && (!o_release || o_release_len == WB_BEAT_INDEX_W'(o_awlen))));

  // Fixed AW fields
  aw_fields :
  assert property (@(posedge i_clk) !o_awvalid || (o_awid == AXI_ID_W'(AXI_WB_ID) &&
      o_awsize == 3'd5 && o_awburst == 2'b01 && !o_awlock && o_awcache == 4'b0011 &&
      o_awprot == 3'b000));

  // No W during the idle gap, and W passes every word otherwise
  gap_kept :
  assert property (@(posedge i_clk) !i_rst_n ||
      (o_wvalid == (i_word_valid && gap_r == '0) && o_word_ready == (i_wready && gap_r == '0)));

  // Responses with nothing outstanding are ignored, and an early one is an error
  error_counted :
  assert property (@(posedge i_clk) !i_rst_n ||
      o_error == (b_done && (i_bresp != AXI_RESP_OKAY || early)));

  // Idle exactly when every burst has sent its data and has its response
  idle_exact :
  assert property (@(posedge i_clk) !i_rst_n ||
      o_idle == (!o_awvalid && writes_r == '0 && unsent_r == '0));

  // The master's counts against the bursts seen on the channels
  inv_outstanding :
  assert property (@(posedge i_clk) !i_rst_n ||
      i_state_outstanding == writes_r + WB_OUTSTANDING_W'(o_awvalid));

  inv_written :
  assert property (@(posedge i_clk) !i_rst_n || sent_r == $signed(
      (WB_OUTSTANDING_W + 2)'(i_state_written)
  ) - $signed(
      (WB_OUTSTANDING_W + 2)'(i_state_early)
  ));

  inv_unsent :
  assert property (@(posedge i_clk) !i_rst_n ||
      32'(unsent_r) + 32'(i_state_written) == 32'(writes_r) + 32'(i_state_early));

  inv_early :
  assert property (@(posedge i_clk) !i_rst_n || i_state_early == '0 || i_state_written == '0);

  inv_early_bound :
  assert property (@(posedge i_clk) !i_rst_n ||
      32'(i_state_outstanding) + 32'(i_state_early) <= WB_MAX_WRITES);

endmodule
