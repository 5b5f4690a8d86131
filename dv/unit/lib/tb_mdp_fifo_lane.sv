// Single-clock FIFO testbench lane

module tb_mdp_fifo_lane #(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input int   valid_pct,
    input int   ready_pct
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;

  logic [  WIDTH-1:0] model      [$];
  int                 errors = 0;
  int                 pushes = 0;
  int                 pops = 0;

  mdp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_level(level)
  );

  initial begin
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("[%0t] DEPTH %0d: %s", $time, DEPTH, what);
  endtask

  // Check outputs against the queue and drive new inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready || out_valid) fail("handshake active in reset");
      model.delete();
    end else begin
      if (in_ready !== (model.size() < DEPTH)) fail("ready is not 'not full'");
      if (out_valid !== (model.size() > 0)) fail("valid is not 'not empty'");
      if (int'(level) != model.size())
        fail($sformatf("level %0d, expected %0d", level, model.size()));
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) fail($sformatf("data %h, expected %h", out_data, model[0]));
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
    in_valid  <= ($urandom_range(99) < valid_pct);
    out_ready <= ($urandom_range(99) < ready_pct);
    in_data   <= WIDTH'($urandom);
  end

endmodule
