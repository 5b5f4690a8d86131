// Register file with one read and one write port

module mdp_ram_1r1w #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[WORDS];
  logic [WIDTH-1:0] rdata_r;

  // Write port
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read port, old word on a collision
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // An address can leave the array only when WORDS is not a power of two
  if ((1 << ADDR_W) != WORDS) begin : g_addr_check
    ram_1r1w_waddr_in_range :
    assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < WORDS);

    ram_1r1w_raddr_in_range :
    assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < WORDS);
  end

endmodule
