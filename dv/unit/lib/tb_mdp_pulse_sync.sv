// Pulse crossing and reset bridge testbench

module tb_mdp_pulse_sync;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;
  logic src_pulse;
  logic src_want = 1'b0;
  logic src_busy;
  logic dst_pulse;
  logic a_xrst_n;
  logic b_xrst_n;

  int   src_period = 1000;
  int   dst_period = 1000;
  int   pulse_pct = 0;
  int   errors = 0;

  // Pulses and the count they carry as data
  int   sent = 0;
  int   received = 0;
  int   last_seen = 0;
  int   resets_since_seen = 0;

  mdp_pulse_sync u_dut (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_pulse(src_pulse),
      .o_src_busy (src_busy),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_pulse(dst_pulse)
  );

  mdp_reset_sync u_bridge (
      .i_a_clk   (src_clk),
      .i_a_rst_n (src_rst_n),
      .i_b_clk   (dst_clk),
      .i_b_rst_n (dst_rst_n),
      .o_a_xrst_n(a_xrst_n),
      .o_b_xrst_n(b_xrst_n)
  );

  // Clocks, destination offset so that edges never meet
  initial begin
    void'($value$plusargs("src_period=%d", src_period));
    void'($value$plusargs("dst_period=%d", dst_period));
    forever #(src_period / 2) src_clk = !src_clk;
  end

  initial begin
    #137;
    forever #(dst_period / 2) dst_clk = !dst_clk;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("[%0t] %s", $time, what);
  endtask

  // Send pulses, only when not busy
  assign src_pulse = src_want && !src_busy;

  always @(posedge src_clk) begin
    if (src_pulse) sent <= sent + 1;
    src_want <= src_rst_n && ($urandom_range(99) < pulse_pct);
  end

  // Receive pulses and their data
  always @(posedge dst_clk) begin
    if (dst_pulse) begin
      received++;
      if (sent > last_seen && sent <= last_seen + 1 + resets_since_seen) begin
        last_seen = sent;
        resets_since_seen = 0;
      end else begin
        fail($sformatf("pulse carries count %0d after %0d", sent, last_seen));
        last_seen = sent;
      end
    end
  end

  // Each reset may lose the one pulse in flight
  always @(negedge src_rst_n or negedge dst_rst_n) resets_since_seen++;

  // Bridge checks: after a reset of either side, both sides are held together
  // before the reset side is released, the reset side is still held in the
  // cycle after its reset, and the other side is released first.
  bit a_owed_overlap = 1'b0;
  bit b_owed_overlap = 1'b0;
  bit a_first = 1'b0;
  bit b_first = 1'b0;
  bit a_alone = 1'b0;
  bit b_alone = 1'b0;
  bit a_in_reset = 1'b0;
  bit b_in_reset = 1'b0;
  bit a_xrst_was = 1'b0;
  bit b_xrst_was = 1'b0;
  int overlaps = 0;

  function automatic void check_overlap();
    if (!a_xrst_n && !b_xrst_n && (a_owed_overlap || b_owed_overlap)) begin
      a_owed_overlap = 1'b0;
      b_owed_overlap = 1'b0;
      overlaps++;
    end
  endfunction

  always @(posedge src_clk) begin
    check_overlap();
    if (!src_rst_n) begin
      a_owed_overlap = 1'b1;
      a_first = 1'b1;
      if (!a_in_reset) a_alone = b_xrst_n;
      a_in_reset = 1'b1;
      b_alone = 1'b0;
    end else begin
      a_in_reset = 1'b0;
      if (a_first && a_xrst_n) fail("source side not held in the cycle after its reset");
      a_first = 1'b0;
      if (a_xrst_n && a_owed_overlap) fail("source side released before both sides were held");
      if (a_xrst_n && !a_xrst_was && a_alone && !b_xrst_n && dst_rst_n) begin
        fail("source side released before the destination side after a source reset");
      end
    end
    a_xrst_was = a_xrst_n;
  end

  always @(posedge dst_clk) begin
    check_overlap();
    if (!dst_rst_n) begin
      b_owed_overlap = 1'b1;
      b_first = 1'b1;
      if (!b_in_reset) b_alone = a_xrst_n;
      b_in_reset = 1'b1;
      a_alone = 1'b0;
    end else begin
      b_in_reset = 1'b0;
      if (b_first && b_xrst_n) fail("destination side not held in the cycle after its reset");
      b_first = 1'b0;
      if (b_xrst_n && b_owed_overlap) fail("destination side released before both sides were held");
      if (b_xrst_n && !b_xrst_was && b_alone && !a_xrst_n && src_rst_n) begin
        fail("destination side released before the source side after a destination reset");
      end
    end
    b_xrst_was = b_xrst_n;
  end

  // Wait until both sides run and nothing is in flight
  task automatic settle();
    int limit = 1000;
    while ((src_busy || !a_xrst_n || !b_xrst_n) && limit > 0) begin
      @(posedge src_clk);
      @(posedge dst_clk);
      limit--;
    end
    repeat (4) @(posedge dst_clk);
    repeat (4) @(posedge src_clk);
    if (limit == 0) fail("crossing did not settle");
  endtask

  task automatic traffic(input string name, input int pct, input int pulses);
    int start = sent;
    int limit = 100000;
    pulse_pct = pct;
    while (sent - start < pulses && limit > 0) begin
      @(posedge src_clk);
      limit--;
    end
    pulse_pct = 0;
    if (limit == 0) fail($sformatf("no progress in %s", name));
    settle();
    $display("phase %s: %0d pulses sent, %0d received in all", name, sent - start, received);
  endtask

  task automatic reset_src(input int cycles);
    @(negedge src_clk) src_rst_n = 1'b0;
    repeat (cycles) @(negedge src_clk);
    src_rst_n = 1'b1;
  endtask

  task automatic reset_dst(input int cycles);
    @(negedge dst_clk) dst_rst_n = 1'b0;
    repeat (cycles) @(negedge dst_clk);
    dst_rst_n = 1'b1;
  endtask

  // Two resets of one side in quick succession with pulses asked for
  // throughout. Once the source has been held for the second reset and runs
  // again, every pulse it takes must arrive exactly once.
  int sent_mark = 0;
  int received_after = 0;

  bit watch_holds = 1'b0;
  int late_holds = 0;

  always @(posedge dst_clk) begin
    if (dst_pulse && sent > sent_mark) received_after++;
  end

  always @(posedge src_clk or posedge dst_clk) begin
    if (watch_holds && (!u_dut.src_xrst_n || !u_dut.dst_xrst_n)) late_holds++;
  end

  task automatic double_resets(input int rounds);
    int gap;
    int sent_start;
    for (int i = 0; i < rounds; i++) begin
      gap = 1 + (i % 24);
      sent_mark = 1 << 30;
      pulse_pct = 100;
      if (i % 2 == 0) begin
        reset_src(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
        repeat (gap) @(negedge src_clk);
        reset_src(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
      end else begin
        reset_dst(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
        repeat (gap) @(negedge dst_clk);
        reset_dst(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
      end

      // The source sees a destination reset within three of its clocks
      repeat (4) @(posedge src_clk);
      while (!u_dut.src_xrst_n) @(posedge src_clk);
      sent_start = sent;
      sent_mark = sent_start;
      received_after = 0;
      while (!u_dut.dst_xrst_n) @(posedge dst_clk);
      late_holds = 0;
      watch_holds = 1'b1;
      while (sent - sent_start < 12) @(posedge src_clk);
      pulse_pct = 0;
      settle();
      watch_holds = 1'b0;
      if (late_holds != 0) fail($sformatf("round %0d, gap %0d: a side held again", i, gap));
      if (received_after != sent - sent_start) begin
        fail($sformatf("round %0d, gap %0d: %0d pulses sent after the holds, %0d received", i,
                       gap, sent - sent_start, received_after));
      end
    end
    $display("phase double resets: %0d rounds, %0d pulses received in all", rounds, received);
  endtask

  initial begin
    int quiet_count;
    int slow_period;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_mdp_pulse_sync.vcd");
      $dumpvars;
    end
    #1;
    $display("tb_mdp_pulse_sync: source period %0d ps, destination period %0d ps", src_period,
             dst_period);
    slow_period = (src_period > dst_period) ? src_period : dst_period;
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    settle();

    if ($test$plusargs("double_reset")) begin
      double_resets(96);
      if (errors == 0) begin
        $display("PASS: tb_mdp_pulse_sync, %0d pulses received", received);
        $finish;
      end else begin
        $display("FAIL: tb_mdp_pulse_sync, %0d errors", errors);
        $fatal(1);
      end
    end

    traffic("steady", 40, 300);
    if (last_seen != sent) fail($sformatf("%0d pulses sent, last one seen %0d", sent, last_seen));
    traffic("back to back", 100, 300);
    if (last_seen != sent) fail($sformatf("%0d pulses sent, last one seen %0d", sent, last_seen));

    // Single-cycle and longer resets with no traffic must never make a pulse
    quiet_count = received;
    for (int i = 0; i < 60; i++) begin
      #($urandom_range(2 * slow_period));
      case (i % 4)
        0: reset_src(1);
        1: reset_dst(1);
        2: reset_src(1 + $urandom_range(20));
        default: reset_dst(1 + $urandom_range(20));
      endcase
      settle();
    end
    if (received != quiet_count) fail($sformatf("%0d false pulses", received - quiet_count));
    $display("phase idle resets: 60 resets, %0d false pulses", received - quiet_count);

    // Resets in mid-traffic lose at most the pulse in flight
    pulse_pct = 50;
    for (int i = 0; i < 40; i++) begin
      #($urandom_range(20 * slow_period));
      if (i % 2 == 0) reset_src(1 + ((i % 4 == 0) ? 0 : $urandom_range(4)));
      else reset_dst(1 + ((i % 4 == 1) ? 0 : $urandom_range(4)));
    end
    pulse_pct = 0;
    settle();
    $display("phase traffic resets: 40 resets, %0d pulses sent, %0d received in all", sent,
             received);

    // Every pulse after the last reset arrives exactly once
    last_seen = sent;
    resets_since_seen = 0;
    traffic("after resets", 60, 300);
    if (last_seen != sent) fail($sformatf("%0d pulses sent, last one seen %0d", sent, last_seen));
    $display("%0d overlaps of both holds seen", overlaps);
    if (overlaps < 100) fail("too few resets reached the bridge");

    if (errors == 0) begin
      $display("PASS: tb_mdp_pulse_sync, %0d pulses received", received);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_pulse_sync, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
