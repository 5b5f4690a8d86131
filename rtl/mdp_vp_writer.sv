// Video port line buffer and FIFO feeder

module mdp_vp_writer
  import mdp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Crossing state from the port
    input  logic                             i_link_ok,
    input  logic                             i_port_running,
    input  logic       [VP_LINE_COUNT_W-1:0] i_count_gray,
    input  logic                             i_evt_valid,
    input  logic       [VP_LINE_COUNT_W-1:0] i_evt_count,
    // Frame starts and composed pixels
    input  logic                             i_frame_start,
    input  logic                             i_frame_field,
    input  logic                             i_frame_enable,
    input  logic                             i_valid,
    output logic                             o_ready,
    input  port_beat_t                       i_beat,
    // Write side of the port FIFO
    output logic                             o_fifo_valid,
    input  logic                             i_fifo_ready,
    output logic                             o_fifo_header,
    output port_pix_t  [            PPC-1:0] o_fifo_pix,
    output logic                             o_fifo_sof,
    output logic                             o_fifo_field,
    output logic       [VP_LINE_COUNT_W-1:0] o_fifo_tag
);

  localparam int unsigned CNT_W = VP_LINE_COUNT_W;
  localparam int unsigned EXT_W = COORD_W + 2;
  localparam int unsigned ADDR_W = LINE_PAIR_W;
  localparam int unsigned WORD_W = PPC * PORT_PIX_W;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(MAX_LINE_PAIRS - 1);

  function automatic logic [CNT_W-1:0] gray_to_bin(input logic [CNT_W-1:0] gray);
    logic [CNT_W-1:0] bin;
    bin[CNT_W-1] = gray[CNT_W-1];
    for (int i = CNT_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // The port's count has passed a line once it is strictly later
  function automatic logic is_passed(input logic [EXT_W-1:0] count, input logic [EXT_W-1:0] target);
    logic [EXT_W-1:0] delta;
    delta = count - target;
    return (delta != '0) && !delta[EXT_W-1];
  endfunction

  logic                          live_r;
  logic [ CNT_W-1:0]             count_bin_r;
  logic [ EXT_W-1:0]             count_ext_r;
  logic [ CNT_W-1:0]             count_delta;
  logic [ CNT_W-1:0]             evt_delta;
  logic                          evt_valid_r;
  logic [ EXT_W-1:0]             evt_ext_r;
  logic [ EXT_W-1:0]             base_ext_r;
  logic                          base_valid_r;
  logic                          base_passed;
  logic                          flush;

  logic                          frame_r;
  logic                          field_r;
  logic                          drop_r;
  logic                          passed_w_r;
  logic                          line_open_r;
  logic                          first_line_r;
  logic [ EXT_W-1:0]             target_w_r;
  logic [ EXT_W-1:0]             write_lag;
  logic                          write_passed_now;
  logic                          write_passed_next;
  logic [ADDR_W-1:0]             wr_addr_r;
  logic                          wr_buf_r;
  logic                          accept;
  logic                          store;

  logic [       1:0]             fill;
  logic [       1:0]             full_r;
  logic [       1:0]             full_nxt;
  logic [       1:0][ADDR_W-1:0] len_r;
  logic [       1:0][ EXT_W-1:0] target_r;
  logic [       1:0]             sof_r;

  logic                          rd_buf_r;
  logic                          rd_hdr_r;
  logic                          rd_dvalid_r;
  logic [       1:0]             passed_r_r;
  logic                          rd_passed;
  logic [ADDR_W-1:0]             rd_addr_r;
  logic                          rd_full;
  logic [ADDR_W-1:0]             rd_len;
  logic                          rd_issue;
  logic                          hdr_push;
  logic                          data_push;
  logic                          rd_done;
  logic                          rd_abort;

  logic [       1:0]             ram_en;
  logic [       1:0]             ram_we;
  logic [       1:0][ADDR_W-1:0] ram_addr;
  logic [       1:0][WORD_W-1:0] ram_rdata;

  // Leave reset with the input closed for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Extend the port's line count to 18 bits
  // A signed lag on this scale is exact up to 131,071 lines. The lag is at most the
  // active lines since the event that the last frame start followed, which is one
  // frame of up to 65,534 lines and the few lines until the next frame start.
  assign count_delta = count_bin_r - count_ext_r[CNT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_link_ok) begin
      count_bin_r <= '0;
      count_ext_r <= '0;
    end else begin
      count_bin_r <= gray_to_bin(i_count_gray);
      count_ext_r <= count_ext_r + EXT_W'(count_delta);
    end
  end

  // Place the event's count on the extended scale, ahead or behind by a few lines
  assign evt_delta = i_evt_count - count_ext_r[CNT_W-1:0];

  // Take the event's count as the frame base a cycle later
  // A frame start serves only the events that reached the core two or more cycles
  // before it, so a start in the cycle after an event keeps the older base. A start
  // with no base since a crossing reset, such as one held past a port reset, stores
  // nothing, because its lines would carry the tags of the restarted port's lines.
  always_ff @(posedge i_clk) begin
    if (!i_link_ok) begin
      evt_valid_r  <= 1'b0;
      evt_ext_r    <= '0;
      base_ext_r   <= '0;
      base_valid_r <= 1'b0;
    end else begin
      evt_valid_r <= i_evt_valid;
      if (i_evt_valid) begin
        evt_ext_r <= count_ext_r + EXT_W'($signed(evt_delta));
      end
      if (evt_valid_r) begin
        base_ext_r   <= evt_ext_r;
        base_valid_r <= 1'b1;
      end
    end
  end

  // Abandon the frame at a frame start or when the port stops, which a reset of
  // either side also shows because the running level is held low meanwhile
  assign flush   = i_frame_start || !i_port_running;

  // Check the line being written, and the next one for a line end
  // The check is registered, so it is formed a cycle ahead for the target that the
  // next beat will carry. A one-pair line right after a line end or a frame start
  // is then checked like any other.
  assign write_lag         = count_ext_r - target_w_r;
  assign write_passed_now  = is_passed(count_ext_r, target_w_r);
  assign write_passed_next = write_passed_now && (write_lag != EXT_W'(1));
  assign base_passed       = is_passed(count_ext_r, base_ext_r);

  // Store beats of lines the port can still show, drop the others
  // A frame start of disabled settings leaves the frame closed, so its beats are
  // taken at full rate and dropped. The port idles at the end of the commit line,
  // and the HACT of disabled settings is unchecked and can exceed the line store.
  assign accept  = i_valid && o_ready;
  assign store   = accept && frame_r && !passed_w_r && !drop_r;
  assign o_ready = live_r && (!frame_r || passed_w_r || drop_r || !full_r[wr_buf_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      frame_r      <= i_rst_n && i_frame_start && i_frame_enable && i_port_running && base_valid_r;
      field_r      <= i_frame_field;
      drop_r       <= 1'b0;
      passed_w_r   <= base_passed;
      line_open_r  <= 1'b0;
      first_line_r <= 1'b1;
      target_w_r   <= base_ext_r;
      wr_addr_r    <= '0;
      wr_buf_r     <= 1'b0;
    end else begin
      passed_w_r <= write_passed_now;
      if (accept && frame_r) begin
        line_open_r <= !i_beat.eol;
        if (i_beat.eol) begin
          drop_r       <= 1'b0;
          passed_w_r   <= write_passed_next;
          first_line_r <= 1'b0;
          target_w_r   <= target_w_r + EXT_W'(1);
          wr_addr_r    <= '0;
          if (store) begin
            wr_buf_r <= !wr_buf_r;
          end
        end else if (!store) begin
          drop_r <= 1'b1;
        end else if (wr_addr_r != LAST_ADDR) begin
          wr_addr_r <= wr_addr_r + ADDR_W'(1);
        end
      end
    end
  end

  // Describe each filled line for the reader
  always_ff @(posedge i_clk) begin
    if (store && i_beat.eol) begin
      len_r[wr_buf_r]    <= wr_addr_r + ADDR_W'(1);
      target_r[wr_buf_r] <= target_w_r;
      sof_r[wr_buf_r]    <= first_line_r;
    end
  end

  // Fill a buffer at a stored line end, empty it when its line is sent or aborted
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fill[b] = store && i_beat.eol && wr_buf_r == 1'(b);
      if (fill[b]) begin
        full_nxt[b] = 1'b1;
      end else if ((rd_done || rd_abort) && rd_buf_r == 1'(b)) begin
        full_nxt[b] = 1'b0;
      end else begin
        full_nxt[b] = full_r[b];
      end
    end
  end

  // Check both stored lines every cycle
  // A line that reaches the reader, when it is filled or when the reader moves on,
  // then has its check ready before its header can be pushed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      full_r     <= '0;
      passed_r_r <= '0;
    end else begin
      full_r <= full_nxt;
      for (int b = 0; b < 2; b++) begin
        passed_r_r[b] <= full_nxt[b] &&
            (fill[b] ? write_passed_now : is_passed(count_ext_r, target_r[b]));
      end
    end
  end

  // Send a header word, then the words of the line
  assign rd_full   = full_r[rd_buf_r];
  assign rd_len    = len_r[rd_buf_r];
  assign rd_passed = passed_r_r[rd_buf_r];
  assign rd_abort  = rd_full && rd_passed;
  assign hdr_push  = rd_full && !rd_passed && !rd_hdr_r && i_fifo_ready;
  assign data_push = rd_full && !rd_passed && rd_hdr_r && rd_dvalid_r && i_fifo_ready;
  assign rd_issue  = rd_full && !rd_passed && (rd_addr_r < rd_len) && (!rd_dvalid_r || data_push);
  assign rd_done   = data_push && (rd_addr_r == rd_len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || rd_done || rd_abort) begin
      rd_hdr_r    <= 1'b0;
      rd_dvalid_r <= 1'b0;
      rd_addr_r   <= '0;
    end else begin
      if (hdr_push) begin
        rd_hdr_r <= 1'b1;
      end
      if (rd_issue) begin
        rd_addr_r   <= rd_addr_r + ADDR_W'(1);
        rd_dvalid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rd_buf_r <= 1'b0;
    end else if (rd_done || rd_abort) begin
      rd_buf_r <= !rd_buf_r;
    end
  end

  assign o_fifo_valid  = rd_full && !rd_passed && (!rd_hdr_r || rd_dvalid_r);
  assign o_fifo_header = !rd_hdr_r;
  assign o_fifo_pix    = ram_rdata[rd_buf_r];
  assign o_fifo_sof    = sof_r[rd_buf_r];
  assign o_fifo_field  = field_r;
  assign o_fifo_tag    = target_r[rd_buf_r][CNT_W-1:0];

  // Give each line RAM to the writer or to the reader
  for (genvar b = 0; b < 2; b++) begin : g_line
    assign ram_we[b]   = store && (wr_buf_r == 1'(b));
    assign ram_en[b]   = ram_we[b] || (rd_issue && (rd_buf_r == 1'(b)));
    assign ram_addr[b] = ram_we[b] ? wr_addr_r : rd_addr_r;

    mdp_ram_1p #(
        .WORDS(MAX_LINE_PAIRS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(i_beat.pix),
        .o_rdata(ram_rdata[b])
    );
  end

`ifndef SYNTHESIS
  logic             write_passed;
  logic             read_passed;
  logic [EXT_W-1:0] count_q_r;
  port_beat_t       beat_q_r;

  assign write_passed = write_passed_now;
  assign read_passed  = is_passed(count_ext_r, target_r[rd_buf_r]);

  always_ff @(posedge i_clk) begin
    count_q_r <= count_ext_r;
    beat_q_r  <= i_beat;
  end

  // A frame start abandons the beat on offer
  writer_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready && !i_frame_start |=> i_frame_start || (i_valid && i_beat == beat_q_r));

  writer_sol_at_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && frame_r && !i_frame_start |-> i_beat.sol == !line_open_r);

  writer_line_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store && !i_beat.eol |-> wr_addr_r != LAST_ADDR);

  // Take every beat of a frame of disabled settings and store none
  logic frame_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_enable_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_enable_r <= i_frame_enable;
    end
  end

  writer_disabled_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && !frame_enable_r && !i_frame_start |-> o_ready && !store);

  writer_ram_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_we[0] && rd_issue && !rd_buf_r) && !(ram_we[1] && rd_issue && rd_buf_r));

  // Drop lines only once the port is past them
  writer_drop_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && frame_r && !store |-> write_passed);

  writer_abort_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_abort |-> read_passed);

  // Store a beat and push a header only for a line the count of the last cycle had not passed
  writer_store_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !is_passed(count_q_r, target_w_r));

  writer_header_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_push |-> !is_passed(count_q_r, target_r[rd_buf_r]));

  writer_store_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !full_r[wr_buf_r]);

  writer_read_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_full |-> rd_addr_r <= rd_len);

  writer_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rd_full |-> rd_addr_r == '0 && !rd_dvalid_r && !rd_hdr_r);

  // A push without a new read is the line's last, so the read word is never dropped
  writer_push_reads_or_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_push |-> rd_issue || rd_done);

  writer_fifo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      o_fifo_valid && !i_fifo_ready && !rd_passed |=> o_fifo_valid || rd_abort);

  // Mark the frames that serve an event since the last crossing reset
  logic event_last_r;
  logic event_served_r;
  logic frame_served_r;

  always_ff @(posedge i_clk) begin
    if (!i_link_ok) begin
      event_last_r   <= 1'b0;
      event_served_r <= 1'b0;
    end else begin
      event_last_r   <= i_evt_valid;
      event_served_r <= event_served_r || event_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_ok) begin
      frame_served_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_served_r <= event_served_r;
    end
  end

  // Send nothing of a frame started for an event from before a crossing reset
  writer_store_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> frame_served_r);

  writer_header_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_push |-> frame_served_r);
`endif

endmodule
