// Layer word FIFO testbench

module tb_layer_fifo;
  import mdp_pkg::*;
  import tb_layer_pkg::*;

  localparam int WORDS = 8;

  logic                                               clk = 1'b0;
  logic                                               rst_n = 1'b0;
  logic                                               flush = 1'b0;
  logic                                               push_valid = 1'b0;
  logic        [PBUF_GRANT_WORDS-1:0]                 push_wvalid = '0;
  logic        [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] push_data;
  logic                                               room;
  logic                                               word_valid;
  logic                                               word_ready = 1'b0;
  logic        [      AXI_DATA_W-1:0]                 word;

  logic        [      AXI_DATA_W-1:0]                 expected          [$];
  int                                                 errors = 0;
  longint                                             pushed = 0;
  longint                                             popped = 0;
  longint                                             cycle = 0;
  int unsigned                                        push_percent = 50;
  int unsigned                                        pop_percent = 50;

  always #1 clk = ~clk;

  mdp_layer_fifo #(
      .WORDS(WORDS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_push_valid (push_valid),
      .i_push_wvalid(push_wvalid),
      .i_push_data  (push_data),
      .o_room       (room),
      .o_valid      (word_valid),
      .i_ready      (word_ready),
      .o_word       (word)
  );

  function automatic logic [AXI_DATA_W-1:0] random_word();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) value[32*i+:32] = random32();
    return value;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Push when room is offered, as the buffer does
  always @(negedge clk) begin
    push_valid  = 1'b0;
    push_wvalid = PBUF_GRANT_WORDS'(random32());
    push_data   = {random_word(), random_word()};
    if (room && chance(push_percent)) begin
      push_valid  = 1'b1;
      push_wvalid = chance(50) ? 2'b11 : 2'b01;
    end
    word_ready = chance(pop_percent);
  end

  // Check room, order and the flush
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      expected.delete();
      if (room) fail("room during reset");
    end else begin
      if (room != (expected.size() <= WORDS - PBUF_GRANT_WORDS)) begin
        fail($sformatf("room %0d with %0d words held", room, expected.size()));
      end
      if (flush && word_valid) fail("word offered during a flush");
      if (!flush && !word_valid && expected.size() > 0) fail("word held but not offered");
      if (word_valid && word_ready) begin
        popped++;
        if (expected.size() == 0) fail("word out of an empty FIFO");
        else if (word != expected.pop_front()) fail("word out of order");
      end
      if (push_valid) begin
        for (int i = 0; i < PBUF_GRANT_WORDS; i++) begin
          if (push_wvalid[i]) begin
            expected.push_back(push_data[i]);
            pushed++;
          end
        end
      end
      if (flush) expected.delete();
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(longint'(seed));
    $display("tb_layer_fifo: seed %0d", seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 100; phase++) begin
      push_percent = between(0, 4) * 25;
      pop_percent  = between(0, 4) * 25;
      repeat (between(
          50, 500
      )) begin
        @(negedge clk);
        flush = chance(1);
        if (chance(1)) rst_n = 1'b0;
        else rst_n = 1'b1;
      end
      flush = 1'b0;
      rst_n = 1'b1;
      if (phase % 20 == 19)
        $display(
            "tb_layer_fifo: %0d phases, %0d words in, %0d out, %0d errors",
            phase + 1,
            pushed,
            popped,
            errors
        );
    end
    if (errors == 0 && popped > 1000) begin
      $display("PASS tb_layer_fifo seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL tb_layer_fifo seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
