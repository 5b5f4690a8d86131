// Single-port RAM

module mdp_ram_1p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[WORDS];
  logic [WIDTH-1:0] rdata_r;

  // Access the array
  // A write also returns the old word. The macro leaves read data undefined in
  // a write cycle, so no user may rely on it.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

  // An address can leave the array only when WORDS is not a power of two
  if ((1 << ADDR_W) != WORDS) begin : g_addr_check
    ram_1p_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < WORDS);
  end

endmodule
