// Register file, commit engine and configuration checker

module mdp_regs
  import mdp_pkg::*;
  import mdp_regs_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic       [ APB_ADDR_W-1:0]            i_paddr,
    input  logic       [ APB_DATA_W-1:0]            i_pwdata,
    input  logic       [ APB_STRB_W-1:0]            i_pstrb,
    // PPROT is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [            2:0]            i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [ APB_DATA_W-1:0]            o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr,
    output out_cfg_t   [NUM_OUTPUTS-1:0]            o_out_cfg,
    output layer_cfg_t [ NUM_LAYERS-1:0]            o_layer_cfg,
    output wb_cfg_t                                 o_wb_cfg,
    input  logic       [NUM_OUTPUTS-1:0]            i_commit_evt,
    input  logic       [NUM_OUTPUTS-1:0]            i_field_evt,
    input  logic       [NUM_OUTPUTS-1:0]            i_port_running,
    output logic       [NUM_OUTPUTS-1:0]            o_frame_start,
    output logic       [NUM_OUTPUTS-1:0]            o_frame_field,
    output logic       [NUM_OUTPUTS-1:0]            o_port_cfg_send,
    output logic       [ NUM_LAYERS-1:0]            o_layer_start,
    output logic       [ NUM_LAYERS-1:0]            o_layer_field,
    output clut_wr_t   [            1:0]            o_clut_wr,
    output scoef_wr_t  [NUM_SCALERS-1:0]            o_scoef_wr,
    output gamma_wr_t  [NUM_OUTPUTS-1:0]            o_gamma_wr,
    input  logic       [NUM_OUTPUTS-1:0]            i_underflow_valid,
    input  logic       [NUM_OUTPUTS-1:0][     15:0] i_underflow_pixels,
    input  logic       [ NUM_LAYERS-1:0]            i_bus_error,
    input  logic       [ NUM_LAYERS-1:0]            i_starved,
    input  logic                                    i_wb_busy,
    input  logic                                    i_wb_done,
    input  logic                                    i_wb_overflow,
    input  logic                                    i_wb_error,
    input  logic                                    i_wb_skip,
    input  logic       [NUM_OUTPUTS-1:0]            i_crc_valid,
    input  logic       [NUM_OUTPUTS-1:0][CRC_W-1:0] i_crc_result,
    input  logic       [NUM_OUTPUTS-1:0]            i_crc_mismatch,
    input  logic       [NUM_OUTPUTS-1:0]            i_frozen,
    output logic       [  AXI_QOS_W-1:0]            o_qos_normal,
    output logic       [  AXI_QOS_W-1:0]            o_qos_urgent,
    output logic       [  AXI_QOS_W-1:0]            o_qos_write,
    output logic                                    o_wb_start,
    output logic                                    o_wb_copy_busy,
    output logic                                    o_irq
);

  // APB
  // Table and error fields of the decoded access are used in the APB module.
  // verilator lint_off UNUSEDSIGNAL
  dec_t setup_dec;
  dec_t dec;
  // verilator lint_on UNUSEDSIGNAL
  logic [APB_DATA_W-1:0] setup_rdata;
  logic [APB_DATA_W-1:0] global_rdata;
  logic [APB_DATA_W-1:0] bank_rdata;
  logic reg_write;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] wmask;
  logic [APB_DATA_W-1:0] merged;
  logic global_write;
  logic go_write;
  logic shadow_write;
  logic wb_start;
  logic wb_start_r;

  // Banks and checker
  out_cfg_t [NUM_OUTPUTS-1:0] out_shadow;
  layer_cfg_t [NUM_LAYERS-1:0] layer_shadow;
  wb_cfg_t wb_shadow;
  logic [NUM_LAYERS-1:0] layer_change;
  logic restart;
  logic check_ready;
  logic [NUM_OWNERS-1:0] check_good;
  logic [NUM_OWNERS-1:0][RULE_W-1:0] check_cause;
  logic [NUM_OWNERS-1:0][NUM_LAYERS-1:0] check_layers;
  derived_t [NUM_LAYERS-1:0] derived;

  // Commit
  logic [NUM_OUTPUTS-1:0] out_enable;
  logic [NUM_OWNERS-1:0] commit;
  logic [NUM_OWNERS-1:0] reject;
  logic [NUM_OWNERS-1:0] go;
  logic [NUM_OWNERS-1:0] commit_done;
  logic [NUM_OWNERS-1:0][31:0] reject_cause;
  logic [NUM_OWNERS-1:0] verdict_ready;
  logic [NUM_OWNERS-1:0] verdict_good;
  logic [NUM_OWNERS-1:0] copy_running;
  logic copy_wb_bank;

  // Tables
  logic [NUM_TABLES-1:0] table_write;
  logic [NUM_TABLES-1:0] table_read;
  logic [NUM_TABLES-1:0] table_busy;
  logic [NUM_TABLES-1:0] copy_start;
  logic [NUM_TABLES-1:0][APB_DATA_W-1:0] table_rdata;

  // Status
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [11:0] qos;
  logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] underflow_count;
  logic [NUM_LAYERS-1:0][COUNT_W-1:0] bus_error_count;
  logic [NUM_LAYERS-1:0][COUNT_W-1:0] starve_count;
  logic [NUM_OUTPUTS-1:0][CRC_W-1:0] crc_result;
  logic [NUM_OUTPUTS-1:0][COUNT_W-1:0] frame_count;
  logic [4:0] wb_status;

  mdp_regs_apb u_apb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_setup_dec  (setup_dec),
      .i_setup_rdata(setup_rdata),
      .o_dec        (dec),
      .o_reg_write  (reg_write),
      .o_wdata      (wdata),
      .o_wmask      (wmask),
      .o_merged     (merged),
      .o_table_write(table_write),
      .o_table_read (table_read),
      .i_table_busy (table_busy),
      .i_table_rdata(table_rdata)
  );

  // Read the global registers
  always_comb begin
    global_rdata = '0;
    case (setup_dec.index)
      GLB_ID: global_rdata = ID_VALUE;
      GLB_VERSION: global_rdata = VERSION_VALUE;
      GLB_GO: global_rdata[NUM_OWNERS-1:0] = go;
      GLB_COMMIT_STATUS: begin
        global_rdata[2:0]   = verdict_ready;
        global_rdata[6:4]   = verdict_good;
        global_rdata[10:8]  = copy_running;
        global_rdata[13:12] = i_port_running;
        global_rdata[14]    = i_wb_busy;
      end
      GLB_REJECT_CAUSE0: global_rdata = reject_cause[0];
      GLB_REJECT_CAUSE1: global_rdata = reject_cause[1];
      GLB_REJECT_CAUSE_WB: global_rdata = reject_cause[OWNER_WB_INDEX];
      GLB_ACTIVE_OWNERS: begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          global_rdata[2*l+:2] = o_layer_cfg[l].owner;
        end
      end
      GLB_IRQ_STATUS: global_rdata[IRQ_W-1:0] = irq_status;
      GLB_IRQ_ENABLE: global_rdata[IRQ_W-1:0] = irq_enable;
      GLB_QOS: global_rdata[11:0] = qos;
      GLB_UNDERFLOW0: global_rdata = underflow_count[0];
      GLB_UNDERFLOW1: global_rdata = underflow_count[1];
      GLB_CRC_RESULT0: global_rdata = crc_result[0];
      GLB_CRC_RESULT1: global_rdata = crc_result[1];
      GLB_FRAME_COUNT0: global_rdata = frame_count[0];
      GLB_FRAME_COUNT1: global_rdata = frame_count[1];
      GLB_WB_STATUS: global_rdata[4:0] = wb_status;
      default: begin
        if ((setup_dec.index >= GLB_BUS_ERROR0) && (setup_dec.index <= GLB_BUS_ERROR3)) begin
          global_rdata = bus_error_count[2'(setup_dec.index-GLB_BUS_ERROR0)];
        end
        if ((setup_dec.index >= GLB_STARVE0) && (setup_dec.index <= GLB_STARVE3)) begin
          global_rdata = starve_count[2'(setup_dec.index-GLB_STARVE0)];
        end
      end
    endcase
  end

  assign setup_rdata = (setup_dec.kind == DEC_GLOBAL) ? global_rdata : bank_rdata;

  // Classify the writes
  // Every completed write to a shadow register restarts the checker, even
  // with no strobe set.
  assign global_write = reg_write && (dec.kind == DEC_GLOBAL);
  assign go_write = global_write && (dec.index == GLB_GO);
  assign shadow_write = reg_write && dec.shadow;
  assign wb_start = reg_write && (dec.kind == DEC_WB) && (dec.index == WB_START) &&
      wdata[0] && wmask[0];
  assign restart = shadow_write || go_write || (commit != '0) || (reject != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_start_r <= 1'b0;
    end else begin
      wb_start_r <= wb_start;
    end
  end

  assign o_wb_start = wb_start_r;
  assign o_wb_copy_busy = copy_running[OWNER_WB_INDEX];

  mdp_regs_bank u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (shadow_write),
      .i_write_kind  (dec.kind),
      .i_write_unit  (dec.unit),
      .i_write_index (dec.index),
      .i_word        (merged),
      .i_read_kind   (setup_dec.kind),
      .i_read_unit   (setup_dec.unit),
      .i_read_index  (setup_dec.index),
      .o_read_word   (bank_rdata),
      .i_commit      (commit),
      .i_derived     (derived),
      .o_out_shadow  (out_shadow),
      .o_layer_shadow(layer_shadow),
      .o_wb_shadow   (wb_shadow),
      .o_out_active  (o_out_cfg),
      .o_layer_active(o_layer_cfg),
      .o_wb_active   (o_wb_cfg),
      .o_layer_change(layer_change)
  );

  mdp_regs_check u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (restart),
      .i_out_shadow  (out_shadow),
      .i_out_active  (o_out_cfg),
      .i_layer_shadow(layer_shadow),
      .i_layer_active(o_layer_cfg),
      .i_wb_shadow   (wb_shadow),
      .i_go          (go),
      .o_ready       (check_ready),
      .o_good        (check_good),
      .o_cause       (check_cause),
      .o_layers      (check_layers),
      .o_derived     (derived)
  );

  // Enable of each output's active bank
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_out_enable
    assign out_enable[k] = o_out_cfg[k].port.enable;
  end

  mdp_regs_commit u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_go_write     (go_write),
      .i_go_bits      (wdata[NUM_OWNERS-1:0] & wmask[NUM_OWNERS-1:0]),
      .i_ready        (check_ready),
      .i_good         (check_good),
      .i_cause        (check_cause),
      .i_layers       (check_layers),
      .i_commit_evt   (i_commit_evt),
      .i_field_evt    (i_field_evt),
      .i_out_enable   (out_enable),
      .i_port_running (i_port_running),
      .i_wb_busy      (i_wb_busy),
      .i_layer_shadow (layer_shadow),
      .i_layer_active (o_layer_cfg),
      .i_layer_change (layer_change),
      .i_wb_start     (wb_start),
      .i_table_write  (table_write),
      .i_table_busy   (table_busy),
      .o_commit       (commit),
      .o_reject       (reject),
      .o_go           (go),
      .o_copy_start   (copy_start),
      .o_copy_wb_bank (copy_wb_bank),
      .o_commit_done  (commit_done),
      .o_reject_cause (reject_cause),
      .o_verdict_ready(verdict_ready),
      .o_verdict_good (verdict_good),
      .o_copy_running (copy_running),
      .o_frame_start  (o_frame_start),
      .o_frame_field  (o_frame_field),
      .o_port_cfg_send(o_port_cfg_send),
      .o_layer_start  (o_layer_start),
      .o_layer_field  (o_layer_field)
  );

  // CLUTs of the graphics layers
  for (genvar g = 0; g < 2; g++) begin : g_clut
    logic [CLUT_W-1:0] rdata;
    logic [CLUT_AW-1:0] copy_addr;
    logic [0:0][CLUT_W-1:0] copy_data;
    logic copy_valid;

    mdp_regs_table #(
        .ENTRIES(CLUT_DEPTH),
        .WIDTH  (CLUT_W),
        .LANES  (1)
    ) u_table (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_apb_write (table_write[TBL_CLUT0+g]),
        .i_apb_read  (table_read[TBL_CLUT0+g]),
        .i_apb_lane  (1'b0),
        .i_apb_addr  (dec.table_addr[CLUT_AW-1:0]),
        .i_apb_wdata (wdata[CLUT_W-1:0]),
        .o_apb_rdata (rdata),
        .i_copy_start(copy_start[TBL_CLUT0+g]),
        .o_busy      (table_busy[TBL_CLUT0+g]),
        .o_copy_valid(copy_valid),
        .o_copy_addr (copy_addr),
        .o_copy_data (copy_data)
    );

    assign table_rdata[TBL_CLUT0+g] = APB_DATA_W'(rdata);
    assign o_clut_wr[g].we = copy_valid;
    assign o_clut_wr[g].addr = copy_addr;
    assign o_clut_wr[g].data = copy_data[0];
  end

  // Scaler coefficients of V0, V1 and write-back
  for (genvar s = 0; s < NUM_SCALERS; s++) begin : g_scoef
    logic [SCALE_COEF_W-1:0] rdata;

    mdp_regs_scoef u_table (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_apb_write (table_write[TBL_SCOEF0+s]),
        .i_apb_read  (table_read[TBL_SCOEF0+s]),
        .i_apb_addr  (dec.table_addr),
        .i_apb_wdata (wdata[SCALE_COEF_W-1:0]),
        .o_apb_rdata (rdata),
        .i_copy_start(copy_start[TBL_SCOEF0+s]),
        .i_copy_bank ((s == NUM_SCALERS - 1) && copy_wb_bank),
        .o_busy      (table_busy[TBL_SCOEF0+s]),
        .o_copy      (o_scoef_wr[s])
    );

    assign table_rdata[TBL_SCOEF0+s] = APB_DATA_W'(rdata);
  end

  // Gamma tables, one lane per channel
  for (genvar k = 0; k < NUM_OUTPUTS; k++) begin : g_gamma
    logic [GAMMA_W-1:0] rdata;
    logic [GAMMA_AW-1:0] copy_addr;
    logic [2:0][GAMMA_W-1:0] copy_data;
    logic copy_valid;

    mdp_regs_table #(
        .ENTRIES(GAMMA_DEPTH),
        .WIDTH  (GAMMA_W),
        .LANES  (3)
    ) u_table (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_apb_write (table_write[TBL_GAMMA0+k]),
        .i_apb_read  (table_read[TBL_GAMMA0+k]),
        .i_apb_lane  (dec.table_addr[GAMMA_AW+:2]),
        .i_apb_addr  (dec.table_addr[GAMMA_AW-1:0]),
        .i_apb_wdata (wdata[GAMMA_W-1:0]),
        .o_apb_rdata (rdata),
        .i_copy_start(copy_start[TBL_GAMMA0+k]),
        .o_busy      (table_busy[TBL_GAMMA0+k]),
        .o_copy_valid(copy_valid),
        .o_copy_addr (copy_addr),
        .o_copy_data (copy_data)
    );

    // Lane 0 holds c0, which the write port carries in data[2]
    assign table_rdata[TBL_GAMMA0+k] = APB_DATA_W'(rdata);
    assign o_gamma_wr[k].we = copy_valid;
    assign o_gamma_wr[k].addr = copy_addr;
    assign o_gamma_wr[k].data[2] = copy_data[0];
    assign o_gamma_wr[k].data[1] = copy_data[1];
    assign o_gamma_wr[k].data[0] = copy_data[2];
  end

  mdp_regs_status u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (global_write),
      .i_index           (dec.index),
      .i_wdata           (wdata),
      .i_wmask           (wmask),
      .i_merged          (merged[IRQ_W-1:0]),
      .i_commit_done     (commit_done),
      .i_reject          (reject),
      .i_frame_start     (o_frame_start),
      .i_underflow_valid (i_underflow_valid),
      .i_underflow_pixels(i_underflow_pixels),
      .i_bus_error       (i_bus_error),
      .i_starved         (i_starved),
      .i_wb_busy         (i_wb_busy),
      .i_wb_done         (i_wb_done),
      .i_wb_overflow     (i_wb_overflow),
      .i_wb_error        (i_wb_error),
      .i_wb_skip         (i_wb_skip),
      .i_crc_valid       (i_crc_valid),
      .i_crc_result      (i_crc_result),
      .i_crc_mismatch    (i_crc_mismatch),
      .i_frozen          (i_frozen),
      .o_irq_status      (irq_status),
      .o_irq_enable      (irq_enable),
      .o_qos             (qos),
      .o_underflow_count (underflow_count),
      .o_bus_error_count (bus_error_count),
      .o_starve_count    (starve_count),
      .o_crc_result      (crc_result),
      .o_frame_count     (frame_count),
      .o_wb_status       (wb_status),
      .o_irq             (o_irq)
  );

  assign o_qos_normal = qos[3:0];
  assign o_qos_urgent = qos[7:4];
  assign o_qos_write  = qos[11:8];

  regs_port_send_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_port_cfg_send == $past(
      commit[NUM_OUTPUTS-1:0]
  ));

  regs_no_shadow_write_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_write |=> !check_ready);

endmodule
