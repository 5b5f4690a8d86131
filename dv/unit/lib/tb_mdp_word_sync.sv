// Held word crossing testbench

module tb_mdp_word_sync;

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned VALUE_W = 16;
  localparam int unsigned WIDTH = SEQ_W + VALUE_W;

  logic               src_clk = 1'b0;
  logic               dst_clk = 1'b0;
  logic               src_rst_n = 1'b0;
  logic               dst_rst_n = 1'b0;
  logic               src_send;
  logic               src_want = 1'b0;
  logic [  WIDTH-1:0] src_word;
  logic               src_busy;
  logic               dst_valid;
  logic [  WIDTH-1:0] dst_word;

  int                 src_period = 1000;
  int                 dst_period = 1000;
  int                 send_pct = 0;
  int                 errors = 0;

  // Words sent, numbered from 1, and the value each one carried
  int                 sent = 0;
  int                 received = 0;
  int                 last_seen = 0;
  int                 resets_since_seen = 0;
  logic [VALUE_W-1:0] sent_value            [int];
  logic [VALUE_W-1:0] next_value;

  mdp_word_sync #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_send (src_send),
      .i_src_word (src_word),
      .o_src_busy (src_busy),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_word (dst_word)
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

  // Send numbered words of random value, only when not busy
  assign src_send = src_want && !src_busy;
  assign src_word = {SEQ_W'(sent + 1), next_value};

  always @(posedge src_clk) begin
    if (src_send) begin
      sent_value[sent+1] = next_value;
      sent <= sent + 1;
      next_value <= VALUE_W'($urandom);
    end
    src_want <= src_rst_n && ($urandom_range(99) < send_pct);
  end

  // Receive words: each is a later word than the last, with its own value
  int               seq;
  logic [WIDTH-1:0] word_was;
  bit               word_known = 1'b0;

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      word_known = 1'b0;
    end else if (dst_valid) begin
      received++;
      seq = int'(dst_word[WIDTH-1:VALUE_W]);
      if (seq <= last_seen || seq > sent) begin
        fail($sformatf("word number %0d after %0d, with %0d sent", seq, last_seen, sent));
      end else if (dst_word[VALUE_W-1:0] != sent_value[seq]) begin
        fail($sformatf(
             "word number %0d carries %h, sent with %h", seq, dst_word[VALUE_W-1:0], sent_value[seq]
             ));
      end else if (seq > last_seen + 1 + resets_since_seen) begin
        fail($sformatf(
             "words %0d to %0d lost with %0d resets", last_seen + 1, seq - 1, resets_since_seen));
      end
      last_seen = seq;
      resets_since_seen = 0;
      word_was = dst_word;
      word_known = 1'b1;
    end else if (word_known && dst_word != word_was) begin
      fail("destination word changed without a valid");
      word_was = dst_word;
    end
  end

  // Each reset may lose the one word in flight
  always @(negedge src_rst_n or negedge dst_rst_n) resets_since_seen++;

  // Wait until both sides run and nothing is in flight
  task automatic settle();
    int limit = 1000;
    while ((src_busy || !u_dut.u_pulse.src_xrst_n || !u_dut.u_pulse.dst_xrst_n) && limit > 0) begin
      @(posedge src_clk);
      @(posedge dst_clk);
      limit--;
    end
    repeat (4) @(posedge dst_clk);
    repeat (4) @(posedge src_clk);
    if (limit == 0) fail("crossing did not settle");
  endtask

  task automatic traffic(input string name, input int pct, input int words);
    int start = sent;
    int limit = 100000;
    send_pct = pct;
    while (sent - start < words && limit > 0) begin
      @(posedge src_clk);
      limit--;
    end
    send_pct = 0;
    if (limit == 0) fail($sformatf("no progress in %s", name));
    settle();
    $display("phase %s: %0d words sent, %0d received in all", name, sent - start, received);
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

  // Two resets of one side in quick succession with words offered throughout.
  // Once the source has been held for the second reset and runs again, every
  // word it takes must arrive exactly once.
  int sent_mark = 0;
  int received_after = 0;

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_valid && int'(dst_word[WIDTH-1:VALUE_W]) > sent_mark) received_after++;
  end

  task automatic double_resets(input int rounds);
    int gap;
    int sent_start;
    for (int i = 0; i < rounds; i++) begin
      gap = 1 + (i % 24);
      sent_mark = 1 << 30;
      send_pct = 100;
      if (i % 2 == 0) begin
        reset_src(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
        repeat (gap) @(negedge src_clk);
        reset_src(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
      end else begin
        reset_dst(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
        repeat (gap) @(negedge dst_clk);
        reset_dst(((i % 6 >= 4) ? 1 + $urandom_range(2) : 1));
      end

      // Count from the release of the source after the holds
      repeat (4) @(posedge src_clk);
      while (!u_dut.u_pulse.src_xrst_n) @(posedge src_clk);
      sent_start = sent;
      sent_mark = sent_start;
      received_after = 0;
      while (sent - sent_start < 12) @(posedge src_clk);
      send_pct = 0;
      settle();
      if (received_after != sent - sent_start) begin
        fail($sformatf(
             "round %0d, gap %0d: %0d words sent after the holds, %0d received",
             i,
             gap,
             sent - sent_start,
             received_after
             ));
      end
    end
    $display("phase double resets: %0d rounds, %0d words received in all", rounds, received);
  endtask

  initial begin
    int quiet_count;
    int slow_period;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_mdp_word_sync.vcd");
      $dumpvars;
    end
    next_value = VALUE_W'($urandom);
    #1;
    $display("tb_mdp_word_sync: source period %0d ps, destination period %0d ps", src_period,
             dst_period);
    slow_period = (src_period > dst_period) ? src_period : dst_period;
    repeat (3) @(negedge src_clk);
    repeat (3) @(negedge dst_clk);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    settle();

    if ($test$plusargs("double_reset")) begin
      double_resets(96);
    end else begin
      traffic("steady", 40, 300);
      if (last_seen != sent) fail($sformatf("%0d words sent, last one seen %0d", sent, last_seen));
      traffic("back to back", 100, 300);
      if (last_seen != sent) fail($sformatf("%0d words sent, last one seen %0d", sent, last_seen));

      // Single-cycle and longer resets with no traffic must never make a word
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
      if (received != quiet_count) fail($sformatf("%0d false words", received - quiet_count));
      $display("phase idle resets: 60 resets, %0d false words", received - quiet_count);

      // Resets in mid-traffic lose at most the word in flight
      send_pct = 50;
      for (int i = 0; i < 40; i++) begin
        #($urandom_range(20 * slow_period));
        if (i % 2 == 0) reset_src(1 + ((i % 4 == 0) ? 0 : $urandom_range(4)));
        else reset_dst(1 + ((i % 4 == 1) ? 0 : $urandom_range(4)));
      end
      send_pct = 0;
      settle();
      $display("phase traffic resets: 40 resets, %0d words sent, %0d received in all", sent,
               received);

      // Every word after the last reset arrives exactly once
      traffic("after resets", 60, 300);
      if (last_seen != sent) fail($sformatf("%0d words sent, last one seen %0d", sent, last_seen));
    end

    if (received == 0) fail("no word received");
    if (errors == 0) begin
      $display("PASS: tb_mdp_word_sync, %0d words sent, %0d received", sent, received);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_word_sync, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
