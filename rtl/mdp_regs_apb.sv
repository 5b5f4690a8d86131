// APB4 slave front end of mdp_regs

module mdp_regs_apb
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    input  logic [APB_ADDR_W-1:0]                 i_paddr,
    input  logic [APB_DATA_W-1:0]                 i_pwdata,
    input  logic [APB_STRB_W-1:0]                 i_pstrb,
    output logic [APB_DATA_W-1:0]                 o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    output dec_t                                  o_setup_dec,
    input  logic [APB_DATA_W-1:0]                 i_setup_rdata,
    output dec_t                                  o_dec,
    output logic                                  o_reg_write,
    output logic [APB_DATA_W-1:0]                 o_wdata,
    output logic [APB_DATA_W-1:0]                 o_wmask,
    output logic [APB_DATA_W-1:0]                 o_merged,
    output logic [NUM_TABLES-1:0]                 o_table_write,
    output logic [NUM_TABLES-1:0]                 o_table_read,
    input  logic [NUM_TABLES-1:0]                 i_table_busy,
    input  logic [NUM_TABLES-1:0][APB_DATA_W-1:0] i_table_rdata
);

  logic [1:0] byte_offset_unused;
  logic decoded_r;
  dec_t dec_r;
  logic [APB_DATA_W-1:0] rdata_r;
  logic read_issued_r;
  logic setup;
  logic access;
  logic table_access;
  logic table_busy;
  logic ready;
  logic issue;

  // Decode in the setup cycle
  // An access phase that arrives without a setup phase, as after a core reset
  // in mid-transfer, is decoded first and so gets one wait state.
  assign setup = i_psel && (!i_penable || !decoded_r);
  assign access = i_psel && i_penable && decoded_r;
  assign o_setup_dec = decode(i_paddr[APB_ADDR_W-1:2], i_pwrite, i_pstrb);

  always_ff @(posedge i_clk) begin
    if (setup) begin
      dec_r   <= o_setup_dec;
      rdata_r <= i_setup_rdata;
    end
  end

  // Address bits 1:0 are ignored
  assign byte_offset_unused = i_paddr[1:0];

  // Hold table accesses while their copy runs
  // A table read is issued in the first access cycle and completes in the
  // next. A copy that starts in between drops the read, and it is issued
  // again when the copy ends.
  assign table_access = access && (dec_r.kind == DEC_TABLE);
  assign table_busy = i_table_busy[dec_r.table_id];
  assign issue = table_access && !i_pwrite && !table_busy && !read_issued_r;

  always_comb begin
    if (!access) begin
      ready = 1'b0;
    end else if (dec_r.kind != DEC_TABLE) begin
      ready = 1'b1;
    end else if (i_pwrite) begin
      ready = !table_busy;
    end else begin
      ready = read_issued_r && !table_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoded_r     <= 1'b0;
      read_issued_r <= 1'b0;
    end else begin
      if (setup) begin
        decoded_r <= 1'b1;
      end else if (ready) begin
        decoded_r <= 1'b0;
      end
      read_issued_r <= issue || (read_issued_r && table_access && !table_busy && !ready);
    end
  end

  // Complete the access
  assign o_pready  = i_rst_n && ready;
  assign o_pslverr = o_pready && dec_r.error;

  always_comb begin
    o_prdata = '0;
    if (ready && !dec_r.error) begin
      o_prdata = (dec_r.kind == DEC_TABLE) ? i_table_rdata[dec_r.table_id] : rdata_r;
    end
  end

  // Write strobes and merged words
  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) begin
      o_wmask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign o_dec = dec_r;
  assign o_wdata = i_pwdata;
  assign o_merged = (rdata_r & ~o_wmask) | (i_pwdata & o_wmask);
  assign o_reg_write = o_pready && i_pwrite && !dec_r.error && (dec_r.kind != DEC_TABLE);

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    assign o_table_write[t] = o_pready && i_pwrite && !dec_r.error && (dec_r.kind == DEC_TABLE) &&
        (dec_r.table_id == TABLE_ID_W'(t));
    assign o_table_read[t] = issue && (dec_r.table_id == TABLE_ID_W'(t));
  end

  apb_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !o_pready |=> !i_penable || ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  )));

  apb_table_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |=> !(i_psel && i_penable) || o_pready || table_busy);

  apb_register_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && (dec_r.kind != DEC_TABLE) |-> o_pready);

endmodule
