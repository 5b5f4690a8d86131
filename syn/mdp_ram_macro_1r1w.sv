// One ASAP7 register file macro

module mdp_ram_macro_1r1w
  import mdp_ram_macro_pkg::*;
#(
    parameter int unsigned KIND = 0,
    localparam int unsigned WORDS = WORDS_1R1W[KIND],
    localparam int unsigned WIDTH = WIDTH_1R1W[KIND],
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Instance the macro of this kind
  // The order of the cases follows the shape tables of the package.
  case (KIND)
    0: begin : g_kind
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rdata_out(o_rdata)
      );
    end
    1: begin : g_kind
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rdata_out(o_rdata)
      );
    end
    2: begin : g_kind
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_kind
      $error("mdp_ram_macro_1r1w: no macro of kind %0d", KIND);
    end
  endcase

endmodule
