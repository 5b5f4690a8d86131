// Pixel buffer RAM: two columns of single-port macros

module mdp_pbuf_ram
  import mdp_pkg::*;
#(
    parameter  int unsigned WORDS   = PBUF_WORDS,
    localparam int unsigned COLUMNS = 2,
    localparam int unsigned ROWS    = WORDS / COLUMNS,
    localparam int unsigned ROW_W   = $clog2(ROWS)
) (
    input  logic                               i_clk,
    input  logic [COLUMNS-1:0]                 i_en,
    input  logic [COLUMNS-1:0]                 i_we,
    input  logic [COLUMNS-1:0][     ROW_W-1:0] i_row,
    input  logic [COLUMNS-1:0][AXI_DATA_W-1:0] i_wdata,
    output logic [COLUMNS-1:0][AXI_DATA_W-1:0] o_rdata
);

  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_AW = $clog2(MACRO_WORDS);
  localparam int unsigned MACROS = ROWS / MACRO_WORDS;
  localparam int unsigned SELECT_W = ROW_W - MACRO_AW;

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    logic [MACROS-1:0][AXI_DATA_W-1:0] macro_rdata;
    logic [SELECT_W-1:0] select_r;

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      mdp_ram_1p #(
          .WORDS(MACRO_WORDS),
          .WIDTH(AXI_DATA_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (i_en[c] && (i_row[c][ROW_W-1:MACRO_AW] == SELECT_W'(m))),
          .i_we   (i_we[c]),
          .i_addr (i_row[c][MACRO_AW-1:0]),
          .i_wdata(i_wdata[c]),
          .o_rdata(macro_rdata[m])
      );
    end

    // Select the macro read in the previous cycle
    always_ff @(posedge i_clk) begin
      if (i_en[c]) begin
        select_r <= i_row[c][ROW_W-1:MACRO_AW];
      end
    end

    assign o_rdata[c] = macro_rdata[select_r];
  end

endmodule
