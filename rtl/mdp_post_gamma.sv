// Output gamma tables

module mdp_post_gamma
  import mdp_pkg::*;
#(
    parameter int unsigned READ_OFFSET = 5
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  gamma_wr_t                              i_gamma_wr,
    output logic                                   o_write_slot,
    input  logic                                   i_read,
    input  logic      [PPC-1:0][2:0][GAMMA_AW-1:0] i_index,
    output logic      [PPC-1:0][2:0][ GAMMA_W-1:0] o_entry
);

  localparam int unsigned COMPS = 3;

  logic [READ_OFFSET:0]                            write_r;
  logic [READ_OFFSET:0][GAMMA_AW-1:0]              address_r;
  logic [READ_OFFSET:0][   COMPS-1:0][GAMMA_W-1:0] data_r;
  logic                                            write_now;

  // Delay table writes into a free read slot
  // Every RAM has one port. The input takes no beat in the cycle after a
  // write arrives, and the write reaches the RAMs exactly when that gap
  // passes their read stage, so no lookup ever meets a write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= {write_r[READ_OFFSET-1:0], i_gamma_wr.we};
    end
  end

  always_ff @(posedge i_clk) begin
    address_r <= {address_r[READ_OFFSET-1:0], i_gamma_wr.addr};
    data_r    <= {data_r[READ_OFFSET-1:0], i_gamma_wr.data};
  end

  assign o_write_slot = write_r[0];
  assign write_now    = write_r[READ_OFFSET];

  // Keep one copy of every channel per pixel
  for (genvar p = 0; p < PPC; p++) begin : g_pixel
    for (genvar c = 0; c < COMPS; c++) begin : g_channel
      mdp_ram_1p #(
          .WORDS(GAMMA_DEPTH),
          .WIDTH(GAMMA_W)
      ) u_table (
          .i_clk  (i_clk),
          .i_en   (i_read || write_now),
          .i_we   (write_now),
          .i_addr (write_now ? address_r[READ_OFFSET] : i_index[p][c]),
          .i_wdata(data_r[READ_OFFSET][c]),
          .o_rdata(o_entry[p][c])
      );
    end
  end

  // Assertions
  gamma_no_read_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && write_now));

endmodule
