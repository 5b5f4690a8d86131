// Single-clock FIFO testbench

module tb_mdp_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   valid_pct = 0;
  int   ready_pct = 0;
  int   errors;
  int   transfers;

  always #5 clk = !clk;

  tb_mdp_fifo_lane #(.DEPTH(4)) u_lane4 (.*);
  tb_mdp_fifo_lane #(.DEPTH(3)) u_lane3 (.*);
  tb_mdp_fifo_lane #(.DEPTH(2)) u_lane2 (.*);

  task automatic run_phase(input string name, input int valid_p, input int ready_p,
                           input int cycles);
    int start_pops;
    start_pops = u_lane4.pops + u_lane3.pops + u_lane2.pops;
    valid_pct  = valid_p;
    ready_pct  = ready_p;
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d words out", name,
             u_lane4.pops + u_lane3.pops + u_lane2.pops - start_pops);
  endtask

  // Reset with both handshakes requested, so the first cycle after it is an access
  task automatic reset_now(input int cycles);
    valid_pct = 100;
    ready_pct = 100;
    @(negedge clk) rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    $display("tb_mdp_fifo: start");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_phase("balanced", 50, 50, 4000);
    run_phase("fill", 90, 20, 4000);
    run_phase("drain", 20, 90, 4000);
    run_phase("streaming", 100, 100, 2000);

    // Measure full-rate streaming
    transfers = u_lane4.pops;
    repeat (1000) @(posedge clk);
    transfers = u_lane4.pops - transfers;
    $display("streaming rate %0d words in 1000 cycles", transfers);
    if (transfers < 1000) begin
      $display("FAIL: FIFO does not stream at one word per cycle");
      errors++;
    end

    // Reset in mid-traffic, then keep going
    for (int i = 0; i < 20; i++) begin
      run_phase("traffic", 70, 60, 50 + $urandom_range(200));
      reset_now(1 + $urandom_range(3));
    end
    $display("20 resets in mid-traffic done");
    run_phase("after reset", 60, 60, 2000);

    errors += u_lane4.errors + u_lane3.errors + u_lane2.errors;
    transfers = u_lane4.pops + u_lane3.pops + u_lane2.pops;
    if (transfers < 20000) begin
      $display("FAIL: only %0d words moved", transfers);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: tb_mdp_fifo, %0d words checked", transfers);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_fifo, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
