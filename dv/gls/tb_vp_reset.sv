// Video port netlist reset check

`timescale 1ns / 10ps

module tb_vp_reset;
  import mdp_pkg::*;

  localparam int RESET_CYCLES = 40;
  localparam int CHECK_CYCLES = 200;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 vp_clk = 1'b0;
  logic                 vp_rst_n = 1'b0;
  out_cfg_t             out_cfg;
  port_beat_t           beat;
  logic                 ready;
  logic                 commit_evt;
  logic                 field_evt;
  logic                 port_running;
  logic                 underflow_valid;
  logic       [   15:0] underflow_pixels;
  logic                 hsync;
  logic                 vsync;
  logic                 de;
  logic                 field;
  port_pix_t  [PPC-1:0] data;
  port_cfg_t            port_cfg;
  logic                 frame_pulse;
  logic                 active;
  logic       [COORD_W-1:0] line;
  logic       [COORD_W-1:0] pair;

  // Drive the inputs to known values
  assign out_cfg = '0;
  assign beat    = '0;

  // Run the core clock at 450 MHz and the port clock at 297 MHz
  always #1.111 clk = !clk;
  always #1.6835 vp_clk = !vp_clk;

  mdp_vp u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_out_cfg         (out_cfg),
      .i_port_cfg_send   (1'b0),
      .i_frame_start     (1'b0),
      .i_frame_field     (1'b0),
      .i_valid           (1'b0),
      .o_ready           (ready),
      .i_beat            (beat),
      .o_commit_evt      (commit_evt),
      .o_field_evt       (field_evt),
      .o_port_running    (port_running),
      .o_underflow_valid (underflow_valid),
      .o_underflow_pixels(underflow_pixels),
      .i_vp_clk          (vp_clk),
      .i_vp_rst_n        (vp_rst_n),
      .o_hsync           (hsync),
      .o_vsync           (vsync),
      .o_de              (de),
      .o_field           (field),
      .o_data            (data),
      .o_port_cfg        (port_cfg),
      .o_frame_pulse     (frame_pulse),
      .o_active          (active),
      .o_line            (line),
      .o_pair            (pair)
  );

  int errors = 0;
  bit [31:0] reported = '0;

  // Report an unknown output once
  task automatic check(input int index, input string name, input logic [1023:0] value,
                       input bit control);
    if ($isunknown(value) && !reported[index]) begin
      reported[index] = 1'b1;
      if (control) begin
        $display("gls: control output %s is unknown at %0.1f ns", name, $realtime);
        errors++;
      end else begin
        $display("gls: data output %s is unknown at %0.1f ns", name, $realtime);
      end
    end
  endtask

  // Check the control outputs in every cycle and the data outputs at the end
  initial begin
    $display("gls: reset from an unknown state, both resets low for %0d port cycles",
             RESET_CYCLES);

    // Make sure the outputs start unknown, or the check below proves nothing
    #0.5;
    if (!$isunknown({ready, port_running, hsync, vsync, de, active})) begin
      $display("gls: reset check FAILED, the outputs are known before any clock edge");
      $finish;
    end
    repeat (RESET_CYCLES) @(posedge vp_clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge vp_clk) vp_rst_n = 1'b1;
    $display("gls: resets released, checking for %0d core cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check(0, "o_ready", ready, 1);
      check(1, "o_commit_evt", commit_evt, 1);
      check(2, "o_field_evt", field_evt, 1);
      check(3, "o_port_running", port_running, 1);
      check(4, "o_underflow_valid", underflow_valid, 1);
      check(5, "o_hsync", hsync, 1);
      check(6, "o_vsync", vsync, 1);
      check(7, "o_de", de, 1);
      check(8, "o_field", field, 1);
      check(9, "o_frame_pulse", frame_pulse, 1);
      check(10, "o_active", active, 1);
      check(11, "o_port_cfg.enable", port_cfg.enable, 1);
    end
    check(12, "o_underflow_pixels", underflow_pixels, 0);
    check(13, "o_data", data, 0);
    check(14, "o_port_cfg", port_cfg, 0);
    check(15, "o_line", line, 0);
    check(16, "o_pair", pair, 0);
    if (errors == 0) begin
      $display("gls: reset check passed, every control output known");
    end else begin
      $display("gls: reset check FAILED, %0d control outputs unknown", errors);
    end
    $finish;
  end

endmodule
