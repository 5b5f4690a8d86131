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

`ifdef MDP_ASAP7
  localparam bit USE_MACROS = WORDS * WIDTH > mdp_ram_macro_pkg::FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_r[WORDS];
    logic [WIDTH-1:0] rdata_r;

    // Access the array
    // A write also returns the old word, as the platform's macro models do.
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end
`ifdef MDP_ASAP7
  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = mdp_ram_macro_pkg::pick_1p(WORDS, WIDTH);
    localparam int unsigned TILE_WORDS = mdp_ram_macro_pkg::WORDS_1P[KIND];
    localparam int unsigned TILE_WIDTH = mdp_ram_macro_pkg::WIDTH_1P[KIND];
    localparam int unsigned TILE_AW = $clog2(TILE_WORDS);
    localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

    logic [TILE_AW-1:0] tile_addr;
    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] row_r;
    logic               read_r;
    logic [  PAD_W-1:0] wdata;
    logic [  PAD_W-1:0] row_rdata [ROWS];
    logic [  PAD_W-1:0] rdata;
    logic [  WIDTH-1:0] held_r;

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_AW-1:0];
      assign row = i_addr[ADDR_W-1:TILE_AW];
    end else begin : g_one_row
      assign tile_addr = TILE_AW'(i_addr);
      assign row = '0;
    end

    assign wdata = PAD_W'(i_wdata);

    // Tile the macros by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        mdp_ram_macro_1p #(
            .KIND(KIND)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (i_en && (row == ROW_W'(r))),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata[c*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Select the row accessed in the previous cycle, else the held word
    // A macro's read data is undefined after a cycle in which it is not
    // enabled, so the wrapper holds the last word itself.
    always_ff @(posedge i_clk) begin
      read_r <= i_en;
      row_r  <= row;
      held_r <= o_rdata;
    end

    assign rdata   = row_rdata[row_r];
    assign o_rdata = read_r ? rdata[WIDTH-1:0] : held_r;

    if (PAD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata[PAD_W-1:WIDTH];
    end
  end
`endif

  // An address can leave the array only when WORDS is not a power of two
  if ((1 << ADDR_W) != WORDS) begin : g_addr_check
    ram_1p_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < WORDS);
  end

endmodule
