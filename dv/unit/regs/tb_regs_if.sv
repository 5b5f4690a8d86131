// Signals and monitors of the mdp_regs testbench

`timescale 1ns / 1ps

interface tb_regs_if;

  import mdp_pkg::*;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT signals
  logic psel = 0, penable = 0, pwrite = 0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready, pslverr;
  out_cfg_t [1:0] out_cfg;
  layer_cfg_t [3:0] layer_cfg;
  wb_cfg_t wb_cfg;
  logic [1:0] commit_evt = '0, field_evt = '0, port_running = '0;
  logic [1:0] frame_start, frame_field, port_cfg_send;
  logic [3:0] layer_start, layer_field;
  clut_wr_t [1:0] clut_wr;
  scoef_wr_t [2:0] scoef_wr;
  gamma_wr_t [1:0] gamma_wr;
  logic [1:0] underflow_valid = '0;
  logic [1:0][15:0] underflow_pixels = '0;
  logic [3:0] bus_error = '0;
  logic [3:0] starved = '0;
  logic wb_busy = 0, wb_done = 0, wb_overflow = 0, wb_error = 0, wb_skip = 0;
  logic [1:0] crc_valid = '0;
  logic [1:0][31:0] crc_result = '0;
  logic [1:0] crc_mismatch = '0, frozen = '0;
  logic [3:0] qos_normal, qos_urgent, qos_write;
  logic wb_start, irq;
  logic [2:0] commit, reject, commit_done;
  logic force_bus_error = 0;
  logic force_starve = 0;


endinterface
