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

`ifdef MDP_ASAP7
  localparam bit USE_MACROS = WORDS * WIDTH > mdp_ram_macro_pkg::FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops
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
  end
`ifdef MDP_ASAP7
  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = mdp_ram_macro_pkg::pick_1r1w(WORDS, WIDTH);
    localparam int unsigned TILE_WORDS = mdp_ram_macro_pkg::WORDS_1R1W[KIND];
    localparam int unsigned TILE_WIDTH = mdp_ram_macro_pkg::WIDTH_1R1W[KIND];
    localparam int unsigned TILE_AW = $clog2(TILE_WORDS);
    localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

    logic [TILE_AW-1:0] tile_waddr;
    logic [TILE_AW-1:0] tile_raddr;
    logic [  ROW_W-1:0] write_row;
    logic [  ROW_W-1:0] read_row;
    logic [  ROW_W-1:0] read_row_r;
    logic               read_r;
    logic [  PAD_W-1:0] wdata;
    logic [  PAD_W-1:0] row_rdata  [ROWS];
    logic [  PAD_W-1:0] rdata;
    logic [  WIDTH-1:0] held_r;

    // Split each address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign tile_waddr = i_waddr[TILE_AW-1:0];
      assign tile_raddr = i_raddr[TILE_AW-1:0];
      assign write_row  = i_waddr[ADDR_W-1:TILE_AW];
      assign read_row   = i_raddr[ADDR_W-1:TILE_AW];
    end else begin : g_one_row
      assign tile_waddr = TILE_AW'(i_waddr);
      assign tile_raddr = TILE_AW'(i_raddr);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    assign wdata = PAD_W'(i_wdata);

    // Tile the macros by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        mdp_ram_macro_1r1w #(
            .KIND(KIND)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (i_we && (write_row == ROW_W'(r))),
            .i_waddr(tile_waddr),
            .i_wdata(wdata[c*TILE_WIDTH+:TILE_WIDTH]),
            .i_re   (i_re && (read_row == ROW_W'(r))),
            .i_raddr(tile_raddr),
            .o_rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Select the row read in the previous cycle, else the held word
    // A macro's read data is undefined after a cycle without a read, so the
    // wrapper holds the last word itself.
    always_ff @(posedge i_clk) begin
      read_r     <= i_re;
      read_row_r <= read_row;
      held_r     <= o_rdata;
    end

    assign rdata   = row_rdata[read_row_r];
    assign o_rdata = read_r ? rdata[WIDTH-1:0] : held_r;

    if (PAD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata[PAD_W-1:WIDTH];
    end
  end
`endif

  // An address can leave the array only when WORDS is not a power of two
  if ((1 << ADDR_W) != WORDS) begin : g_addr_check
    ram_1r1w_waddr_in_range :
    assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < WORDS);

    ram_1r1w_raddr_in_range :
    assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < WORDS);
  end

endmodule
