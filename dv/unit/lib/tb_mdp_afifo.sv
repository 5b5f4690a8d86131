// Asynchronous FIFO testbench

module tb_mdp_afifo;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  int   wr_pct = 0;
  int   rd_pct = 0;
  int   wr_period = 1000;
  int   rd_period = 1000;
  int   errors = 0;
  int   words;
  int   resets = 0;

  tb_mdp_afifo_lane #(.DEPTH(4)) u_lane4 (.*);
  tb_mdp_afifo_lane #(.DEPTH(16)) u_lane16 (.*);

  // Clocks, read clock offset so that edges never meet
  initial begin
    void'($value$plusargs("wr_period=%d", wr_period));
    void'($value$plusargs("rd_period=%d", rd_period));
    forever #(wr_period / 2) wr_clk = !wr_clk;
  end

  initial begin
    #137;
    forever #(rd_period / 2) rd_clk = !rd_clk;
  end

  function automatic int moved();
    return u_lane4.pops + u_lane16.pops;
  endfunction

  task automatic run_phase(input string name, input int wr_p, input int rd_p, input int words);
    int start = moved();
    int limit = 200 * words;
    wr_pct = wr_p;
    rd_pct = rd_p;
    while (moved() - start < words && limit > 0) begin
      @(posedge wr_clk);
      limit--;
    end
    $display("phase %s: %0d words out", name, moved() - start);
    if (limit == 0) begin
      $display("FAIL: no progress in phase %s", name);
      errors++;
    end
  endtask

  // Reset one side alone with traffic requested throughout
  task automatic reset_write(input int cycles);
    wr_pct = 100;
    rd_pct = 100;
    @(negedge wr_clk) wr_rst_n = 1'b0;
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n = 1'b1;
    resets++;
  endtask

  task automatic reset_read(input int cycles);
    wr_pct = 100;
    rd_pct = 100;
    @(negedge rd_clk) rd_rst_n = 1'b0;
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n = 1'b1;
    resets++;
  endtask

  function automatic bit any_held();
    return u_lane4.wr_held || u_lane4.rd_held || u_lane16.wr_held || u_lane16.rd_held;
  endfunction

  // Two resets of one side in quick succession with traffic throughout. Once
  // both sides run again, no word may be lost, repeated or invented, and
  // neither side may be held again.
  bit watch_holds = 1'b0;
  int late_holds = 0;

  always @(posedge wr_clk or posedge rd_clk) begin
    if (watch_holds && any_held()) late_holds++;
  end

  task automatic double_resets(input int rounds);
    int gap;
    int flushes;
    for (int i = 0; i < rounds; i++) begin
      gap = 1 + (i % 24);
      wr_pct = 90;
      rd_pct = 70;
      if (i % 2 == 0) begin
        @(negedge wr_clk) wr_rst_n = 1'b0;
        repeat ((i % 6 >= 4) ? 1 + $urandom_range(2) : 1) @(negedge wr_clk);
        wr_rst_n = 1'b1;
        repeat (gap) @(negedge wr_clk);
        wr_rst_n = 1'b0;
        repeat ((i % 6 >= 4) ? 1 + $urandom_range(2) : 1) @(negedge wr_clk);
        wr_rst_n = 1'b1;
      end else begin
        @(negedge rd_clk) rd_rst_n = 1'b0;
        repeat ((i % 6 >= 4) ? 1 + $urandom_range(2) : 1) @(negedge rd_clk);
        rd_rst_n = 1'b1;
        repeat (gap) @(negedge rd_clk);
        rd_rst_n = 1'b0;
        repeat ((i % 6 >= 4) ? 1 + $urandom_range(2) : 1) @(negedge rd_clk);
        rd_rst_n = 1'b1;
      end
      resets += 2;

      // The other side sees the reset within three of its clocks
      repeat (4) @(posedge wr_clk);
      repeat (4) @(posedge rd_clk);
      while (any_held()) @(posedge wr_clk);
      flushes = u_lane4.flushes + u_lane16.flushes;
      late_holds = 0;
      watch_holds = 1'b1;
      run_phase("after double reset", 90, 70, 100);
      wr_pct = 0;
      rd_pct = 100;
      repeat (40) @(posedge wr_clk);
      repeat (40) @(posedge rd_clk);
      watch_holds = 1'b0;
      if (late_holds != 0 || u_lane4.flushes + u_lane16.flushes != flushes) begin
        $display("FAIL: round %0d, gap %0d: a side held again after the resets", i, gap);
        errors++;
      end
      if (u_lane4.model.size() != 0 || u_lane16.model.size() != 0) begin
        $display("FAIL: round %0d, gap %0d: words left behind after draining", i, gap);
        errors++;
      end
    end
  endtask

  initial begin
    #1;
    $display("tb_mdp_afifo: write period %0d ps, read period %0d ps", wr_period, rd_period);
    repeat (4) @(negedge wr_clk);
    repeat (4) @(negedge rd_clk);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;

    if ($test$plusargs("double_reset")) begin
      double_resets(96);
      errors += u_lane4.errors + u_lane16.errors;
      words = moved();
      $display("%0d words, %0d resets", words, resets);
      if (errors == 0) begin
        $display("PASS: tb_mdp_afifo, %0d words checked", words);
        $finish;
      end else begin
        $display("FAIL: tb_mdp_afifo, %0d errors", errors);
        $fatal(1);
      end
    end

    run_phase("balanced", 50, 50, 3000);
    run_phase("fill", 90, 20, 1000);
    run_phase("drain", 20, 90, 1000);
    run_phase("streaming", 100, 100, 3000);

    // Resets of each side alone in mid-traffic, down to a single cycle
    for (int i = 0; i < 12; i++) begin
      reset_write((i % 3 == 0) ? 1 : 1 + $urandom_range(5));
      run_phase("after write reset", 70, 60, 100 + $urandom_range(300));
      reset_read((i % 3 == 1) ? 1 : 1 + $urandom_range(5));
      run_phase("after read reset", 60, 70, 100 + $urandom_range(300));
    end

    // Both resets overlapping
    fork
      reset_write(3);
      reset_read(2);
    join
    run_phase("after both resets", 50, 50, 1000);

    // Drain
    wr_pct = 0;
    rd_pct = 100;
    repeat (40) @(posedge wr_clk);
    repeat (40) @(posedge rd_clk);
    if (u_lane4.model.size() != 0 || u_lane16.model.size() != 0) begin
      $display("FAIL: words left behind after draining");
      errors++;
    end

    errors += u_lane4.errors + u_lane16.errors;
    words = moved();
    $display("%0d words, %0d resets, %0d flushes", words, resets,
             u_lane4.flushes + u_lane16.flushes);
    if (words < 10000) begin
      $display("FAIL: only %0d words moved", words);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: tb_mdp_afifo, %0d words checked", words);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_afifo, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
