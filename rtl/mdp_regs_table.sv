// Staging table with copy sequencer

module mdp_regs_table #(
    parameter  int unsigned ENTRIES = 256,
    parameter  int unsigned WIDTH   = 24,
    parameter  int unsigned LANES   = 1,
    localparam int unsigned ADDR_W  = $clog2(ENTRIES),
    localparam int unsigned LANE_W  = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_apb_write,
    input  logic                         i_apb_read,
    input  logic [LANE_W-1:0]            i_apb_lane,
    input  logic [ADDR_W-1:0]            i_apb_addr,
    input  logic [ WIDTH-1:0]            i_apb_wdata,
    output logic [ WIDTH-1:0]            o_apb_rdata,
    input  logic                         i_copy_start,
    output logic                         o_busy,
    output logic                         o_copy_valid,
    output logic [ADDR_W-1:0]            o_copy_addr,
    output logic [ LANES-1:0][WIDTH-1:0] o_copy_data
);

  localparam logic [ADDR_W-1:0] LAST_ENTRY = ADDR_W'(ENTRIES - 1);

  logic              busy_r;
  logic [ADDR_W-1:0] entry_r;
  logic [LANE_W-1:0] read_lane_r;
  logic              read_first_r;
  logic [ WIDTH-1:0] first_r      [LANES];
  logic [ WIDTH-1:0] ram_rdata    [LANES];

  // Sequence the copy
  // Entry 0 is kept in flops as well as in the RAM, so the copy writes it in
  // the first cycle while the RAM reads entry 1. This keeps a full table copy
  // within ENTRIES cycles of the commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      entry_r <= '0;
    end else if (i_copy_start) begin
      busy_r  <= 1'b1;
      entry_r <= '0;
    end else if (busy_r) begin
      busy_r  <= entry_r != LAST_ENTRY;
      entry_r <= entry_r + 1'b1;
    end
  end

  // Remember where an APB read comes from
  always_ff @(posedge i_clk) begin
    if (i_apb_read) begin
      read_lane_r  <= i_apb_lane;
      read_first_r <= i_apb_addr == '0;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic lane_sel;
    assign lane_sel = (LANES == 1) || (i_apb_lane == LANE_W'(lane));

    // Keep entry 0
    always_ff @(posedge i_clk) begin
      if (i_apb_write && lane_sel && (i_apb_addr == '0)) begin
        first_r[lane] <= i_apb_wdata;
      end
    end

    mdp_ram_1p #(
        .WORDS(ENTRIES),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_en   (i_rst_n && (busy_r ? (entry_r != LAST_ENTRY) :
                                      ((i_apb_write || i_apb_read) && lane_sel))),
        .i_we(!busy_r && i_apb_write && lane_sel),
        .i_addr(busy_r ? entry_r + 1'b1 : i_apb_addr),
        .i_wdata(i_apb_wdata),
        .o_rdata(ram_rdata[lane])
    );

    assign o_copy_data[lane] = (entry_r == '0) ? first_r[lane] : ram_rdata[lane];
  end

  assign o_apb_rdata = read_first_r ? first_r[read_lane_r] : ram_rdata[read_lane_r];
  assign o_busy = busy_r;
  assign o_copy_valid = busy_r;
  assign o_copy_addr = entry_r;

  table_no_access_during_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !(i_apb_write || i_apb_read));

  table_copy_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (entry_r == LAST_ENTRY) && !i_copy_start |=> !busy_r);

  table_copy_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (entry_r != LAST_ENTRY) && !i_copy_start |=> busy_r && (entry_r == $past(
      entry_r
  ) + 1'b1));

  table_copy_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_start |=> busy_r && (entry_r == '0));

endmodule
