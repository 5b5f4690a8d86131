// Scaler coefficient staging table with copy sequencer

module mdp_regs_scoef
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_apb_write,
    input  logic                         i_apb_read,
    input  logic      [TABLE_ADDR_W-1:0] i_apb_addr,
    input  logic      [SCALE_COEF_W-1:0] i_apb_wdata,
    output logic      [SCALE_COEF_W-1:0] o_apb_rdata,
    input  logic                         i_copy_start,
    input  logic                         i_copy_bank,
    output logic                         o_busy,
    output scoef_wr_t                    o_copy
);

  localparam int unsigned WORD_AW = $clog2(SCOEF_WORDS);
  localparam int unsigned SLOT_W = $clog2(SCOEF_WORDS_PER_PHASE);
  localparam logic [WORD_AW-1:0] LAST_WORD = WORD_AW'(SCOEF_WORDS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SCOEF_WORDS_PER_PHASE - 1);

  logic reading_r;
  logic [WORD_AW-1:0] read_addr_r;
  logic [SLOT_W-1:0] read_slot_r;
  logic [SCALE_PHASE_W-1:0] read_phase_r;
  logic data_valid_r;
  logic [SLOT_W-1:0] data_slot_r;
  logic [SCALE_PHASE_W-1:0] data_phase_r;
  logic bank_r;
  logic [SCALE_COEF_W-1:0] coef_r[SCOEF_WORDS_PER_PHASE-1];
  logic [SCALE_COEF_W-1:0] ram_rdata;

  // Read the words in order
  // The RAM is idle in reset, so flops of random value never address it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r    <= 1'b0;
      read_addr_r  <= '0;
      read_slot_r  <= '0;
      read_phase_r <= '0;
      data_valid_r <= 1'b0;
      data_slot_r  <= '0;
      data_phase_r <= '0;
    end else begin
      if (i_copy_start) begin
        reading_r    <= 1'b1;
        read_addr_r  <= '0;
        read_slot_r  <= '0;
        read_phase_r <= '0;
      end else if (reading_r) begin
        reading_r   <= read_addr_r != LAST_WORD;
        read_addr_r <= read_addr_r + 1'b1;
        if (read_slot_r == LAST_SLOT) begin
          read_slot_r  <= '0;
          read_phase_r <= read_phase_r + 1'b1;
        end else begin
          read_slot_r <= read_slot_r + 1'b1;
        end
      end
      data_valid_r <= reading_r && !i_copy_start;
      data_slot_r  <= read_slot_r;
      data_phase_r <= read_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy_start) begin
      bank_r <= i_copy_bank;
    end
  end

  // Collect the taps of a phase
  always_ff @(posedge i_clk) begin
    if (data_valid_r && (data_slot_r != LAST_SLOT)) begin
      coef_r[data_slot_r] <= ram_rdata;
    end
  end

  mdp_ram_1p #(
      .WORDS(SCOEF_WORDS),
      .WIDTH(SCALE_COEF_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (reading_r || i_apb_write || i_apb_read)),
      .i_we   (!reading_r && i_apb_write),
      .i_addr (reading_r ? read_addr_r : WORD_AW'(i_apb_addr)),
      .i_wdata(i_apb_wdata),
      .o_rdata(ram_rdata)
  );

  // Write a whole phase
  always_comb begin
    o_copy.we   = data_valid_r && (data_slot_r == LAST_SLOT);
    o_copy.bank = bank_r;
    o_copy.addr = data_phase_r;
    for (int t = 0; t < SCALE_HTAPS; t++) begin
      o_copy.hcoef[t] = coef_r[t];
    end
    for (int t = 0; t < SCALE_VTAPS - 1; t++) begin
      o_copy.vcoef[t] = coef_r[SCALE_HTAPS+t];
    end
    o_copy.vcoef[SCALE_VTAPS-1] = ram_rdata;
  end

  assign o_apb_rdata = ram_rdata;
  assign o_busy = reading_r || data_valid_r;

  scoef_no_access_during_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !(i_apb_write || i_apb_read));

  scoef_copy_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_start |=> reading_r && (read_addr_r == '0) && !data_valid_r);

  scoef_copy_reads_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading_r && (read_addr_r == LAST_WORD) && !i_copy_start |=> !reading_r && data_valid_r);

  scoef_copy_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reading_r && data_valid_r && !i_copy_start |=> !o_busy);

  scoef_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_write || i_apb_read) |-> i_apb_addr < TABLE_ADDR_W'(SCOEF_WORDS));

endmodule
