// RAM models testbench

module tb_mdp_ram #(
    parameter  int unsigned WORDS  = 48,
    parameter  int unsigned WIDTH  = 24,
    localparam int unsigned ADDR_W = $clog2(WORDS)
);

  // Access rates of the phases
  // The sparse phases leave both arrays deselected for many cycles between
  // and after reads, as a stalled reader does.
  localparam int unsigned PHASE_CYCLES = 500;
  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned ACCESS_PERCENT[NUM_PHASES] = '{70, 95, 25, 5};

  logic        clk = 1'b0;
  int          errors = 0;
  int          reads = 0;
  int          held_checks = 0;
  int unsigned cycle = 0;
  int unsigned access_percent;

  always #5 clk = !clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  function automatic string when(input bit idle);
    return idle ? " after a deselected cycle" : "";
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("[%0t] %s", $time, what);
  endtask

  // Single-port RAM
  logic              sp_en = 1'b0;
  logic              sp_we = 1'b0;
  logic [ADDR_W-1:0] sp_addr = '0;
  logic [ WIDTH-1:0] sp_wdata = '0;
  logic [ WIDTH-1:0] sp_rdata;
  logic [ WIDTH-1:0] sp_model        [WORDS];
  logic [ WIDTH-1:0] sp_expect;
  bit                sp_known        [WORDS];
  bit                sp_check = 1'b0;
  bit                sp_idle = 1'b0;

  mdp_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram_1p (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  // Register file
  logic              rf_we = 1'b0;
  logic [ADDR_W-1:0] rf_waddr = '0;
  logic [ WIDTH-1:0] rf_wdata = '0;
  logic              rf_re = 1'b0;
  logic [ADDR_W-1:0] rf_raddr = '0;
  logic [ WIDTH-1:0] rf_rdata;
  logic [ WIDTH-1:0] rf_model           [WORDS];
  logic [ WIDTH-1:0] rf_expect;
  bit                rf_known           [WORDS];
  bit                rf_check = 1'b0;
  bit                rf_idle = 1'b0;
  logic [ADDR_W-1:0] rf_last_raddr = '0;

  mdp_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram_1r1w (
      .i_clk  (clk),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata)
  );

  // Check read data, update the models and drive the next access
  // Read data must hold while no read is made, and a read in the cycle of a
  // write to the same word returns the old word.
  always @(posedge clk) begin
    logic [ADDR_W-1:0] next_waddr;
    access_percent = ACCESS_PERCENT[(cycle/PHASE_CYCLES)%NUM_PHASES];
    cycle++;

    if (sp_check) begin
      if (sp_idle) held_checks++;
      if (sp_rdata !== sp_expect) begin
        fail($sformatf("single-port read %h, expected %h%s", sp_rdata, sp_expect, when(sp_idle)));
      end
    end
    sp_idle <= !sp_en;
    if (sp_en) begin
      sp_check  <= sp_known[sp_addr];
      sp_expect <= sp_model[sp_addr];
      if (sp_known[sp_addr]) reads++;
      if (sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end
    end
    sp_en    <= ($urandom_range(99) < access_percent);
    sp_we    <= ($urandom_range(99) < 40);
    sp_addr  <= ADDR_W'($urandom_range(WORDS - 1));
    sp_wdata <= random_word();

    if (rf_check) begin
      if (rf_idle) held_checks++;
      if (rf_rdata !== rf_expect) begin
        fail($sformatf("register file read %h, expected %h%s", rf_rdata, rf_expect, when(rf_idle)));
      end
    end
    rf_idle <= !rf_re;
    if (rf_re) begin
      rf_check      <= rf_known[rf_raddr];
      rf_expect     <= rf_model[rf_raddr];
      rf_last_raddr <= rf_raddr;
      if (rf_known[rf_raddr]) reads++;
    end
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end

    // Write the word last read now and then, while its read data must hold
    rf_we <= ($urandom_range(99) < 50);
    rf_re <= ($urandom_range(99) < access_percent);
    if ($urandom_range(99) < 20) begin
      next_waddr = rf_re ? rf_raddr : rf_last_raddr;
    end else begin
      next_waddr = ADDR_W'($urandom_range(WORDS - 1));
    end
    rf_waddr <= next_waddr;
    rf_raddr <= ($urandom_range(99) < 20) ? next_waddr : ADDR_W'($urandom_range(WORDS - 1));
    rf_wdata <= random_word();
  end

  initial begin
    $display("tb_mdp_ram: %0d words of %0d bits", WORDS, WIDTH);
    repeat (40000) @(posedge clk);
    $display("%0d reads checked, %0d checks of a word held over a deselected cycle", reads,
             held_checks);
    if (reads < 20000) fail("too few reads of written words");
    if (held_checks < 20000) fail("too few checks of a held word");
    if (errors == 0) begin
      $display("PASS: tb_mdp_ram, %0d reads checked", reads);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_ram, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
