// Interrupts, counters and status registers

module mdp_regs_status
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_write,
    input  logic [  REG_IDX_W-1:0]              i_index,
    input  logic [ APB_DATA_W-1:0]              i_wdata,
    input  logic [ APB_DATA_W-1:0]              i_wmask,
    input  logic [      IRQ_W-1:0]              i_merged,
    input  logic [ NUM_OWNERS-1:0]              i_commit_done,
    input  logic [ NUM_OWNERS-1:0]              i_reject,
    input  logic [NUM_OUTPUTS-1:0]              i_frame_start,
    input  logic [NUM_OUTPUTS-1:0]              i_underflow_valid,
    input  logic [NUM_OUTPUTS-1:0][       15:0] i_underflow_pixels,
    input  logic [ NUM_LAYERS-1:0]              i_bus_error,
    input  logic [ NUM_LAYERS-1:0]              i_starved,
    input  logic                                i_wb_busy,
    input  logic                                i_wb_done,
    input  logic                                i_wb_overflow,
    input  logic                                i_wb_error,
    input  logic                                i_wb_skip,
    input  logic [NUM_OUTPUTS-1:0]              i_crc_valid,
    input  logic [NUM_OUTPUTS-1:0][  CRC_W-1:0] i_crc_result,
    input  logic [NUM_OUTPUTS-1:0]              i_crc_mismatch,
    input  logic [NUM_OUTPUTS-1:0]              i_frozen,
    output logic [      IRQ_W-1:0]              o_irq_status,
    output logic [      IRQ_W-1:0]              o_irq_enable,
    output logic [           11:0]              o_qos,
    output logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] o_underflow_count,
    output logic [ NUM_LAYERS-1:0][COUNT_W-1:0] o_bus_error_count,
    output logic [ NUM_LAYERS-1:0][COUNT_W-1:0] o_starve_count,
    output logic [NUM_OUTPUTS-1:0][  CRC_W-1:0] o_crc_result,
    output logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] o_frame_count,
    output logic [            4:0]              o_wb_status,
    output logic                                o_irq
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [11:0] qos_r;
  logic [3:0] wb_flags_r;
  logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] underflow_r;
  logic [NUM_LAYERS-1:0][COUNT_W-1:0] bus_error_r;
  logic [NUM_LAYERS-1:0][COUNT_W-1:0] starve_r;
  logic [NUM_LAYERS-1:0] starved_r;
  logic [NUM_LAYERS-1:0] starve_event;
  logic [NUM_OUTPUTS-1:0][CRC_W-1:0] crc_r;
  logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] frame_r;

  // Gather interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT+:NUM_OWNERS] = i_commit_done;
    irq_set[IRQ_REJECT+:NUM_OWNERS] = i_reject;
    irq_set[IRQ_FRAME+:NUM_OUTPUTS] = i_frame_start;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      irq_set[IRQ_UNDERFLOW+k] = i_underflow_valid[k] && (i_underflow_pixels[k] != '0);
    end
    irq_set[IRQ_BUS_ERROR+:NUM_LAYERS] = i_bus_error;
    irq_set[IRQ_WB_DONE] = i_wb_done;
    irq_set[IRQ_WB_OVERFLOW] = i_wb_overflow;
    irq_set[IRQ_WB_ERROR] = i_wb_error;
    irq_set[IRQ_WB_SKIP] = i_wb_skip;
    irq_set[IRQ_CRC_MISMATCH+:NUM_OUTPUTS] = i_crc_mismatch;
    irq_set[IRQ_FROZEN+:NUM_OUTPUTS] = i_frozen;
    irq_set[IRQ_STARVE+:NUM_LAYERS] = starve_event;
  end

  // Interrupt status, enable and QoS
  // An event in the cycle of a write-1-to-clear stays set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      qos_r <= QOS_RESET[11:0];
      wb_flags_r <= '0;
    end else begin
      if (i_write && (i_index == GLB_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~IRQ_W'(i_wdata & i_wmask)) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (i_write && (i_index == GLB_IRQ_ENABLE)) begin
        irq_enable_r <= i_merged;
      end
      if (i_write && (i_index == GLB_QOS)) begin
        qos_r <= i_merged[11:0];
      end
      if (i_write && (i_index == GLB_WB_STATUS)) begin
        wb_flags_r <= (wb_flags_r & ~(i_wdata[4:1] & i_wmask[4:1])) |
            {i_wb_skip, i_wb_error, i_wb_overflow, i_wb_done};
      end else begin
        wb_flags_r <= wb_flags_r | {i_wb_skip, i_wb_error, i_wb_overflow, i_wb_done};
      end
    end
  end

  // Count saturating events
  // A clearing write empties the counter first, and an event of the same
  // cycle is then counted.
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_output
    logic [COUNT_W-1:0] base;
    logic [  COUNT_W:0] sum;
    assign base = (i_write && (i_index == GLB_UNDERFLOW0 + REG_IDX_W'(k))) ?
        '0 : underflow_r[k];
    assign sum = {1'b0, base} + (COUNT_W + 1)'(i_underflow_valid[k] ? i_underflow_pixels[k] : '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        underflow_r[k] <= '0;
        crc_r[k] <= '0;
        frame_r[k] <= '0;
      end else begin
        underflow_r[k] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
        if (i_crc_valid[k]) begin
          crc_r[k] <= i_crc_result[k];
        end
        if (i_frame_start[k]) begin
          frame_r[k] <= frame_r[k] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    logic [COUNT_W-1:0] base;
    logic [COUNT_W-1:0] starve_base;
    assign base = (i_write && (i_index == GLB_BUS_ERROR0 + REG_IDX_W'(l))) ?
        '0 : bus_error_r[l];
    assign starve_base = (i_write && (i_index == GLB_STARVE0 + REG_IDX_W'(l))) ? '0 : starve_r[l];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bus_error_r[l] <= '0;
      end else if (i_bus_error[l] && (base != COUNT_MAX)) begin
        bus_error_r[l] <= base + 1'b1;
      end else begin
        bus_error_r[l] <= base;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        starve_r[l] <= '0;
      end else if (starve_event[l] && (starve_base != COUNT_MAX)) begin
        starve_r[l] <= starve_base + 1'b1;
      end else begin
        starve_r[l] <= starve_base;
      end
    end
  end

  // Count a starvation event at the start of each starved run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r <= '0;
    end else begin
      starved_r <= i_starved;
    end
  end

  assign starve_event = i_starved & ~starved_r;

  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_qos = qos_r;
  assign o_underflow_count = underflow_r;
  assign o_bus_error_count = bus_error_r;
  assign o_starve_count = starve_r;
  assign o_crc_result = crc_r;
  assign o_frame_count = frame_r;
  assign o_wb_status = {wb_flags_r, i_wb_busy};
  assign o_irq = (irq_status_r & irq_enable_r) != '0;

  status_event_sets_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_set != '0 |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));

endmodule
