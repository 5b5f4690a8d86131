// RAM models testbench

module tb_mdp_ram #(
    parameter  int unsigned WORDS  = 48,
    parameter  int unsigned WIDTH  = 24,
    localparam int unsigned ADDR_W = $clog2(WORDS)
);

  logic clk = 1'b0;
  int   errors = 0;
  int   reads = 0;

  always #5 clk = !clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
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
  logic [ WIDTH-1:0] rf_model        [WORDS];
  logic [ WIDTH-1:0] rf_expect;
  bit                rf_known        [WORDS];
  bit                rf_check = 1'b0;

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
    if (sp_check && sp_rdata !== sp_expect) begin
      fail($sformatf("single-port read %h, expected %h", sp_rdata, sp_expect));
    end
    if (sp_en) begin
      sp_check  <= sp_known[sp_addr];
      sp_expect <= sp_model[sp_addr];
      if (sp_known[sp_addr]) reads++;
      if (sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end
    end
    sp_en    <= ($urandom_range(99) < 70);
    sp_we    <= ($urandom_range(99) < 40);
    sp_addr  <= ADDR_W'($urandom_range(WORDS - 1));
    sp_wdata <= random_word();

    if (rf_check && rf_rdata !== rf_expect) begin
      fail($sformatf("register file read %h, expected %h", rf_rdata, rf_expect));
    end
    if (rf_re) begin
      rf_check  <= rf_known[rf_raddr];
      rf_expect <= rf_model[rf_raddr];
      if (rf_known[rf_raddr]) reads++;
    end
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end
    rf_we <= ($urandom_range(99) < 50);
    rf_re <= ($urandom_range(99) < 60);
    next_waddr = ADDR_W'($urandom_range(WORDS - 1));
    rf_waddr <= next_waddr;
    rf_raddr <= ($urandom_range(99) < 20) ? next_waddr : ADDR_W'($urandom_range(WORDS - 1));
    rf_wdata <= random_word();
  end

  initial begin
    $display("tb_mdp_ram: %0d words of %0d bits", WORDS, WIDTH);
    repeat (20000) @(posedge clk);
    $display("%0d reads checked", reads);
    if (reads < 10000) fail("too few reads of written words");
    if (errors == 0) begin
      $display("PASS: tb_mdp_ram, %0d reads checked", reads);
      $finish;
    end else begin
      $display("FAIL: tb_mdp_ram, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
