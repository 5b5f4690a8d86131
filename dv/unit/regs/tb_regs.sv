// mdp_regs unit testbench

`timescale 1ns / 1ps

module tb_regs;

  import mdp_pkg::*;
  import tb_regs_env_pkg::*;

  tb_regs_if bus ();

  mdp_regs dut (
      .i_clk             (bus.clk),
      .i_rst_n           (bus.rst_n),
      .i_psel            (bus.psel),
      .i_penable         (bus.penable),
      .i_pwrite          (bus.pwrite),
      .i_paddr           (bus.paddr),
      .i_pwdata          (bus.pwdata),
      .i_pstrb           (bus.pstrb),
      .i_pprot           (bus.pprot),
      .o_prdata          (bus.prdata),
      .o_pready          (bus.pready),
      .o_pslverr         (bus.pslverr),
      .o_out_cfg         (bus.out_cfg),
      .o_layer_cfg       (bus.layer_cfg),
      .o_wb_cfg          (bus.wb_cfg),
      .i_commit_evt      (bus.commit_evt),
      .i_field_evt       (bus.field_evt),
      .i_port_running    (bus.port_running),
      .o_frame_start     (bus.frame_start),
      .o_frame_field     (bus.frame_field),
      .o_port_cfg_send   (bus.port_cfg_send),
      .o_layer_start     (bus.layer_start),
      .o_layer_field     (bus.layer_field),
      .o_clut_wr         (bus.clut_wr),
      .o_scoef_wr        (bus.scoef_wr),
      .o_gamma_wr        (bus.gamma_wr),
      .i_underflow_valid (bus.underflow_valid),
      .i_underflow_pixels(bus.underflow_pixels),
      .i_bus_error       (bus.bus_error),
      .i_starved         (bus.starved),
      .i_wb_busy         (bus.wb_busy),
      .i_wb_done         (bus.wb_done),
      .i_wb_overflow     (bus.wb_overflow),
      .i_wb_error        (bus.wb_error),
      .i_wb_skip         (bus.wb_skip),
      .i_crc_valid       (bus.crc_valid),
      .i_crc_result      (bus.crc_result),
      .i_crc_mismatch    (bus.crc_mismatch),
      .i_frozen          (bus.frozen),
      .o_qos_normal      (bus.qos_normal),
      .o_qos_urgent      (bus.qos_urgent),
      .o_qos_write       (bus.qos_write),
      .o_wb_start        (bus.wb_start),
      .o_irq             (bus.irq)
  );

  // Commit points, seen only to time the checks
  assign bus.commit = dut.commit;
  assign bus.reject = dut.reject;
  assign bus.commit_done = dut.commit_done;

  // Preload a bus error counter next to saturation
  always @(posedge bus.force_bus_error) begin
    force dut.u_status.bus_error_r[0] = 32'hFFFF_FFFE;
    @(negedge bus.clk);
    release dut.u_status.bus_error_r[0];
  end

  // Preload a starvation counter next to saturation
  always @(posedge bus.force_starve) begin
    force dut.u_status.starve_r[2] = 32'hFFFF_FFFE;
    @(negedge bus.clk);
    release dut.u_status.starve_r[2];
  end

  initial begin
    tb_regs_env env;
    string name;
    if (!$value$plusargs("test=%s", name)) name = "apb";
    env = new();
    env.vif = bus;
    env.run(name);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(64'd200_000_000);
    $display("FAIL: time-out");
    $finish;
  end

endmodule
