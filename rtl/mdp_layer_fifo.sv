// Layer word FIFO

module mdp_layer_fifo
  import mdp_pkg::*;
#(
    parameter int unsigned WORDS = 8
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    input  logic                                        i_push_valid,
    input  logic [PBUF_GRANT_WORDS-1:0]                 i_push_wvalid,
    input  logic [PBUF_GRANT_WORDS-1:0][AXI_DATA_W-1:0] i_push_data,
    output logic                                        o_room,
    output logic                                        o_valid,
    input  logic                                        i_ready,
    output logic [      AXI_DATA_W-1:0]                 o_word
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = WORDS / BANKS;
  localparam int unsigned LEVEL_W = $clog2(BANK_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] BANK_FULL = LEVEL_W'(BANK_DEPTH);

  if (PBUF_GRANT_WORDS != BANKS || WORDS % BANKS != 0 || BANK_DEPTH < 2) begin : g_bad_size
    $error(
        "mdp_layer_fifo: WORDS must be an even number of at least 4 and a push at most two words"
    );
  end

  logic                             bank_rst_n;
  logic [BANKS-1:0]                 bank_push;
  logic [BANKS-1:0]                 bank_ready;
  logic [BANKS-1:0]                 bank_room;
  logic [BANKS-1:0][AXI_DATA_W-1:0] bank_wdata;
  logic [BANKS-1:0]                 bank_valid;
  logic [BANKS-1:0]                 bank_pop;
  logic [BANKS-1:0][AXI_DATA_W-1:0] bank_rdata;
  logic [BANKS-1:0][   LEVEL_W-1:0] bank_level;
  logic                             write_bank_r;
  logic                             read_bank_r;
  logic                             stalled;

  // Flush both banks through their synchronous reset
  assign bank_rst_n = i_rst_n && !i_flush;

  // Steer the words of a push
  // Words alternate between the banks, so the first word of a push goes to
  // the bank after the last word written and a second word to the other one.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic slot;
    assign slot = write_bank_r ^ b[0];
    assign bank_push[b] = i_push_valid && i_push_wvalid[slot];
    assign bank_wdata[b] = i_push_data[slot];
    assign bank_pop[b] = i_ready && (read_bank_r == b[0]);
    assign bank_room[b] = bank_level[b] != BANK_FULL;

    mdp_fifo #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(bank_rst_n),
        .i_valid(bank_push[b]),
        .o_ready(bank_ready[b]),
        .i_data (bank_wdata[b]),
        .o_valid(bank_valid[b]),
        .i_ready(bank_pop[b]),
        .o_data (bank_rdata[b]),
        .o_level(bank_level[b])
    );
  end

  // Offer room for a whole grant
  // Room looks only at registered levels, so any push made while it is high
  // fits even when the reader takes nothing in that cycle.
  assign o_room  = i_rst_n && (&bank_room);

  // Read in push order
  assign o_valid = bank_valid[read_bank_r];
  assign o_word  = bank_rdata[read_bank_r];

  // Track the next bank of each side
  always_ff @(posedge i_clk) begin
    if (!bank_rst_n) begin
      write_bank_r <= 1'b0;
      read_bank_r  <= 1'b0;
    end else begin
      if (i_push_valid) begin
        write_bank_r <= write_bank_r ^ i_push_wvalid[0] ^ i_push_wvalid[1];
      end
      if (o_valid && i_ready) begin
        read_bank_r <= !read_bank_r;
      end
    end
  end

  push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_room);

  push_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> i_push_wvalid[0]);

  push_accepted :
  assert property (@(posedge i_clk) disable iff (!bank_rst_n) (bank_push & ~bank_ready) == '0);

  banks_balanced :
  assert property (@(posedge i_clk) disable iff (!bank_rst_n)
      (bank_level[0] == bank_level[1]) ||
      (bank_level[0] == bank_level[1] + 1'b1) ||
      (bank_level[1] == bank_level[0] + 1'b1));

  assign stalled = o_valid && !i_ready && !i_flush;

  word_held :
  assert property (@(posedge i_clk) disable iff (!bank_rst_n) stalled |=> $stable(o_word));

  word_kept :
  assert property (@(posedge i_clk) disable iff (!bank_rst_n) stalled |=> o_valid);

endmodule
