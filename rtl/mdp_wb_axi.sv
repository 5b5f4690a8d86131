// Write-back AXI write master

module mdp_wb_axi
  import mdp_pkg::*;
  import mdp_wb_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_issue_en,
    input  logic      [               15:0] i_idle_cycles,
    input  logic      [      AXI_QOS_W-1:0] i_qos,
    input  logic                            i_burst_valid,
    output logic                            o_burst_ready,
    input  wb_burst_t                       i_burst,
    output logic                            o_release,
    output logic      [WB_BEAT_INDEX_W-1:0] o_release_len,
    input  logic                            i_word_valid,
    output logic                            o_word_ready,
    input  wb_word_t                        i_word,
    output logic      [       AXI_ID_W-1:0] o_awid,
    output logic      [     AXI_ADDR_W-1:0] o_awaddr,
    output logic      [      AXI_LEN_W-1:0] o_awlen,
    output logic      [                2:0] o_awsize,
    output logic      [                1:0] o_awburst,
    output logic                            o_awlock,
    output logic      [                3:0] o_awcache,
    output logic      [                2:0] o_awprot,
    output logic      [      AXI_QOS_W-1:0] o_awqos,
    output logic                            o_awvalid,
    input  logic                            i_awready,
    output logic      [     AXI_DATA_W-1:0] o_wdata,
    output logic      [     AXI_STRB_W-1:0] o_wstrb,
    output logic                            o_wlast,
    output logic                            o_wvalid,
    input  logic                            i_wready,
    // Responses are matched by count, not by ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [       AXI_ID_W-1:0] i_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                1:0] i_bresp,
    input  logic                            i_bvalid,
    output logic                            o_bready,
    output logic                            o_error,
    output logic                            o_idle
);

  localparam logic [WB_OUTSTANDING_W-1:0] MAX_WRITES = WB_OUTSTANDING_W'(WB_MAX_WRITES);

  logic                        load;
  logic                        aw_done;
  logic                        w_done;
  logic                        b_done;
  logic                        b_early;
  logic                        w_last_done;
  logic                        awvalid_r;
  logic [  WB_WORD_ADDR_W-1:0] awaddr_r;
  logic [ WB_BEAT_INDEX_W-1:0] awlen_r;
  logic [       AXI_QOS_W-1:0] awqos_r;
  logic [WB_OUTSTANDING_W-1:0] outstanding_r;
  logic [WB_OUTSTANDING_W-1:0] written_r;
  logic [WB_OUTSTANDING_W-1:0] early_r;
  logic [                15:0] idle_r;

  // Present a complete burst
  // Every burst presented counts as outstanding, so the limit also holds
  // for the one waiting on AWREADY. Nothing is presented while a burst that
  // was answered early still sends its data, which bounds the early count.
  assign load = i_burst_valid && i_issue_en && (!awvalid_r || i_awready) &&
      (outstanding_r != MAX_WRITES) && (early_r == '0);
  assign o_burst_ready = load;
  assign aw_done = o_awvalid && i_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (load) begin
      awvalid_r <= 1'b1;
    end else if (aw_done) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      awaddr_r <= i_burst.addr;
      awlen_r  <= i_burst.len;
      awqos_r  <= i_qos;
    end
  end

  assign o_awid    = AXI_ID_W'(AXI_WB_ID);
  assign o_awaddr  = {awaddr_r, 5'd0};
  assign o_awlen   = AXI_LEN_W'(awlen_r);
  assign o_awsize  = 3'd5;
  assign o_awburst = 2'b01;
  assign o_awlock  = 1'b0;
  assign o_awcache = 4'b0011;
  assign o_awprot  = 3'b000;
  assign o_awqos   = awqos_r;
  assign o_awvalid = awvalid_r && i_rst_n;

  // Release the words of a burst once its address is taken
  assign o_release = aw_done;
  assign o_release_len = awlen_r;

  // Send words, with the idle gap after each burst
  assign o_wvalid = i_word_valid && (idle_r == '0) && i_rst_n;
  assign o_word_ready = i_wready && (idle_r == '0) && i_rst_n;
  assign o_wdata = i_word.data;
  assign o_wstrb = i_word.strb;
  assign o_wlast = i_word.last;
  assign w_done = o_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (w_done && o_wlast) begin
      idle_r <= i_idle_cycles;
    end else if (idle_r != '0) begin
      idle_r <= idle_r - 1'b1;
    end
  end

  // Count responses
  // The burst still waiting on AWREADY is in the count but not yet written,
  // so a response needs more than that one outstanding.
  assign o_bready    = i_rst_n;
  assign b_done      = i_bvalid && o_bready && (outstanding_r > WB_OUTSTANDING_W'(awvalid_r));
  assign w_last_done = w_done && o_wlast;

  // Flag a response that no sent burst waits for
  // It answers the oldest burst still sending, whose last beat then leaves
  // nothing waiting. A response in the cycle of that last beat is early too.
  assign b_early     = b_done && (written_r == '0);
  assign o_error     = b_done && ((i_bresp != AXI_RESP_OKAY) || b_early);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      written_r     <= '0;
      early_r       <= '0;
    end else begin
      outstanding_r <= outstanding_r + WB_OUTSTANDING_W'(load) - WB_OUTSTANDING_W'(b_done);
      written_r <= written_r - WB_OUTSTANDING_W'(b_done && !b_early) +
          WB_OUTSTANDING_W'(w_last_done && (early_r == '0) && !b_early);
      early_r <= early_r + WB_OUTSTANDING_W'(b_early) -
          WB_OUTSTANDING_W'(w_last_done && ((early_r != '0) || b_early));
    end
  end

  assign o_idle = !awvalid_r && (outstanding_r == '0) && (early_r == '0);

  // Protocol checks
`ifndef SYNTHESIS
  localparam int unsigned TALLY_W = 32;
  localparam int unsigned RING_W = $clog2(WB_MAX_WRITES);

  logic [TALLY_W-1:0] aw_beats_r;
  logic [TALLY_W-1:0] aw_bursts_r;
  logic [TALLY_W-1:0] w_beats_r;
  logic [TALLY_W-1:0] w_bursts_r;
  logic [TALLY_W-1:0] b_count_r;
  logic [TALLY_W-1:0] burst_end_r [WB_MAX_WRITES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_beats_r  <= '0;
      aw_bursts_r <= '0;
      w_beats_r   <= '0;
      w_bursts_r  <= '0;
      b_count_r   <= '0;
    end else begin
      if (aw_done) begin
        aw_beats_r <= aw_beats_r + TALLY_W'(o_awlen) + 1'b1;
        aw_bursts_r <= aw_bursts_r + 1'b1;
        burst_end_r[aw_bursts_r[RING_W-1:0]] <= aw_beats_r + TALLY_W'(o_awlen) + 1'b1;
      end
      if (w_done) begin
        w_beats_r <= w_beats_r + 1'b1;
        if (o_wlast) begin
          w_bursts_r <= w_bursts_r + 1'b1;
        end
      end
      if (b_done) begin
        b_count_r <= b_count_r + 1'b1;
      end
    end
  end

  // Address and data hold while stalled
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ) && $stable(
      o_awqos
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));

  // Bursts stay within one 128-byte block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> 32'(o_awaddr[6:5]) + 32'(o_awlen) < AXI_MAX_BEATS);

  // A data beat never leads its address
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid |-> w_beats_r < aw_beats_r);

  // WLAST marks exactly the last beat of each burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid |-> o_wlast == (w_beats_r + 1'b1 == burst_end_r[w_bursts_r[RING_W-1:0]]));

  // A counted response is an error unless the data of the burst it answers
  // has gone. A response with no write outstanding is ignored, so it is not
  // checked.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_done |-> o_error == ((i_bresp != AXI_RESP_OKAY) || (b_count_r >= w_bursts_r)));

  // At most 64 writes from the AW handshake to the response, counting the
  // one presented
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_bursts_r - b_count_r + TALLY_W'(o_awvalid) <= TALLY_W'(WB_MAX_WRITES));

  // Words are released exactly at the AW handshake, with the burst's length
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release == aw_done && (!o_release || o_release_len == WB_BEAT_INDEX_W'(o_awlen)));

  // A response counts only while a write is past its AW handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> b_count_r < aw_bursts_r);

  // Bursts answered early are still sending, and nothing waits behind them
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(written_r) + 32'(awvalid_r) <= 32'(outstanding_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (early_r != '0) |-> (written_r == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(outstanding_r) + 32'(early_r) <= WB_MAX_WRITES);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(written_r) == w_bursts_r - b_count_r + 32'(early_r));

  // No W during the idle gap after a last beat
  logic [15:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (w_done && o_wlast) begin
      gap_r <= i_idle_cycles;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid == (i_word_valid && gap_r == '0) && o_word_ready == (i_wready && gap_r == '0));
`endif

endmodule
