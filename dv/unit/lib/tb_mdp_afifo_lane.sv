// Asynchronous FIFO testbench lane

module tb_mdp_afifo_lane #(
    parameter int unsigned DEPTH = 8
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic rd_clk,
    input logic rd_rst_n,
    input int   wr_pct,
    input int   rd_pct
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic [PTR_W-1:0] wr_level;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic [PTR_W-1:0] rd_level;
  logic             wr_held;
  logic             rd_held;

  logic [WIDTH-1:0] model       [$];
  int               errors = 0;
  int               pushes = 0;
  int               pops = 0;
  int               flushes = 0;

  mdp_afifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .o_wr_level(wr_level),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_data),
      .o_rd_level(rd_level)
  );

  // A side is held while its crossing reset is asserted, and the FIFO is empty
  // once both sides have been held together.
  assign wr_held = !u_dut.wr_xrst_n;
  assign rd_held = !u_dut.rd_xrst_n;

  initial begin
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    wr_data  = '0;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("[%0t] DEPTH %0d: %s", $time, DEPTH, what);
  endtask

  function automatic void flush_if_both_held();
    if (wr_held && rd_held && model.size() != 0) begin
      model.delete();
      flushes++;
    end
  endfunction

  // A side held again after it ran owes a hold of the other side before it
  // may run again, so that the two sides are always cleared together.
  bit wr_was_held = 1'b1;
  bit rd_was_held = 1'b1;
  bit wr_owes_hold = 1'b0;
  bit rd_owes_hold = 1'b0;
  int lone_holds = 0;

  always @(posedge wr_clk) begin
    if (wr_held && !wr_was_held) wr_owes_hold = 1'b1;
    if (wr_held) rd_owes_hold = 1'b0;
    if (!wr_held && wr_owes_hold) begin
      fail("write side released again before the read side was held");
      wr_owes_hold = 1'b0;
      lone_holds++;
    end
    wr_was_held = wr_held;
  end

  always @(posedge rd_clk) begin
    if (rd_held && !rd_was_held) rd_owes_hold = 1'b1;
    if (rd_held) wr_owes_hold = 1'b0;
    if (!rd_held && rd_owes_hold) begin
      fail("read side released again before the write side was held");
      rd_owes_hold = 1'b0;
      lone_holds++;
    end
    rd_was_held = rd_held;
  end

  // Write side
  always @(posedge wr_clk) begin
    flush_if_both_held();
    if (wr_held) begin
      if (wr_ready) fail("write ready while the write side is held");
    end else begin
      if (wr_ready !== (int'(wr_level) < DEPTH)) fail("write ready is not 'level below depth'");
      if (int'(wr_level) > DEPTH) fail($sformatf("write level %0d", wr_level));
      if (model.size() > int'(wr_level)) begin
        fail($sformatf("write level %0d below occupancy %0d", wr_level, model.size()));
      end
      if (wr_valid && wr_ready) begin
        model.push_back(wr_data);
        pushes++;
      end
    end
    wr_valid <= ($urandom_range(99) < wr_pct);
    wr_data  <= $urandom;
  end

  // Read side
  always @(posedge rd_clk) begin
    flush_if_both_held();
    if (rd_held) begin
      if (rd_valid) fail("read valid while the read side is held");
    end else begin
      if (rd_valid !== (rd_level != 0)) fail("read valid is not 'level above zero'");
      if (int'(rd_level) > model.size()) begin
        fail($sformatf("read level %0d above occupancy %0d", rd_level, model.size()));
      end
      if (rd_valid && rd_ready) begin
        if (model.size() == 0) begin
          fail("read from an empty FIFO");
        end else begin
          if (rd_data !== model[0]) fail($sformatf("data %h, expected %h", rd_data, model[0]));
          void'(model.pop_front());
        end
        pops++;
      end
    end
    rd_ready <= ($urandom_range(99) < rd_pct);
  end

endmodule
