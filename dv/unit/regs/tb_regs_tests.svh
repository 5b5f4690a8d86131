// Tests of the mdp_regs testbench

// Register access rules
task test_apb();
  logic [31:0] data;
  logic [15:0] unmapped[$];
  int start_count;

  $display("apb: identity and reset values");
  rd_check(A_ID, 32'h4D44_5055, "ID");
  rd_check(A_VERSION, 32'h0001_0001, "VERSION");
  rd_check(A_GO, 0, "GO");
  rd_check(A_ACTIVE_OWNERS, 32'hFF, "ACTIVE_OWNERS");
  rd_check(A_QOS, 32'hF00, "QOS");
  expect_eq("QOS outputs", {vif.qos_write, vif.qos_urgent, vif.qos_normal}, 12'hF00);
  for (int k = 0; k < 3; k++) rd_check(a_reject(k), 0, "REJECT_CAUSE");
  for (int k = 0; k < 2; k++) begin
    rd_check(16'h030 + 16'(4 * k), 0, "UNDERFLOW_COUNT reset value");
    rd_check(16'h050 + 16'(4 * k), 0, "CRC_RESULT reset value");
    rd_check(16'h058 + 16'(4 * k), 0, "FRAME_COUNT reset value");
  end
  for (int l = 0; l < 4; l++) rd_check(16'h040 + 16'(4 * l), 0, "BUS_ERROR_COUNT reset value");
  for (int l = 0; l < 4; l++) rd_check(16'h070 + 16'(4 * l), 0, "STARVE_COUNT reset value");
  rd_check(16'h020, 0, "IRQ_STATUS reset value");
  rd_check(16'h024, 0, "IRQ_ENABLE reset value");
  rd_check(16'h060, 0, "WB_STATUS reset value");
  for (int k = 0; k < 2; k++) for (int i = 0; i < OUT_REGS; i++) rd_check(a_out(k, i), sh.out_r[k][i], "output reset");
  for (int l = 0; l < 4; l++) begin
    for (int i = 0; i < ((l >= 2) ? LAYER_REGS : GFX_REGS); i++) rd_check(a_layer(l, i), sh.layer_r[l][i], "layer reset");
  end
  for (int i = 0; i < WB_REGS; i++) rd_check(a_wb(i), sh.wb_r[i], "write-back reset");

  $display("apb: random writes with random strobes");
  for (int n = 0; n < 400; n++) begin
    logic [15:0] addr;
    int pick;
    pick = $urandom_range(0, 2);
    if (pick == 0) addr = a_out($urandom_range(0, 1), $urandom_range(0, OUT_REGS - 1));
    else if (pick == 1) begin
      int l;
      l = $urandom_range(0, 3);
      addr = a_layer(l, $urandom_range(0, (l >= 2) ? LAYER_REGS - 1 : GFX_REGS - 1));
    end else addr = a_wb($urandom_range(0, WB_REGS - 2));
    if (n % 7 == 0) addr = addr | 16'(n % 4);
    wr(addr, $urandom, 4'($urandom));
    expect_eq("register write takes no wait state", last_waits, 0);
    rd(addr & 16'hFFFC, data);
    expect_eq("register read takes no wait state", last_waits, 0);
  end
  for (int k = 0; k < 2; k++) for (int i = 0; i < OUT_REGS; i++) rd_check(a_out(k, i), sh.out_r[k][i], "output after writes");
  for (int l = 0; l < 4; l++) begin
    for (int i = 0; i < ((l >= 2) ? LAYER_REGS : GFX_REGS); i++) rd_check(a_layer(l, i), sh.layer_r[l][i], "layer after writes");
  end
  for (int i = 0; i < WB_REGS; i++) rd_check(a_wb(i), sh.wb_r[i], "write-back after writes");

  $display("apb: graphics FORMAT bits 10:8 are read-only zero");
  wr(a_layer(1, L_FORMAT), 32'h0000_0709);
  rd_check(a_layer(1, L_FORMAT), 32'h09, "G1 FORMAT");
  wr(a_layer(3, L_FORMAT), 32'h0000_070C);
  rd_check(a_layer(3, L_FORMAT), 32'h70C, "V1 FORMAT");

  $display("apb: ROTATION is writable on every layer");
  wr(a_layer(0, L_FORMAT), 32'h0000_F709);
  rd_check(a_layer(0, L_FORMAT), 32'h3009, "G0 FORMAT with ROTATION");
  wr(a_layer(1, L_FORMAT), 32'h0000_1000, 4'h2);
  rd_check(a_layer(1, L_FORMAT), 32'h1009, "G1 FORMAT with ROTATION strobed alone");
  wr(a_layer(2, L_FORMAT), 32'hFFFF_FFFF);
  rd_check(a_layer(2, L_FORMAT), 32'h371F, "V0 FORMAT with ROTATION");

  $display("apb: unmapped addresses");
  unmapped = '{16'h002C, 16'h0038, 16'h003C, 16'h0064, 16'h00FC, 16'h015C, 16'h017C, 16'h01DC,
               16'h0244, 16'h02FC, 16'h0378, 16'h03FC, 16'h0450, 16'h047C, 16'h0480, 16'h0800,
               16'h0FFC, 16'h1800, 16'h1FFC, 16'h2018, 16'h201C, 16'h2030, 16'h203C, 16'h2FF8,
               16'h3018, 16'h4FFC, 16'h5000, 16'h7FFC, 16'hB000, 16'hBFFC, 16'hF000, 16'hFFFC,
               16'h006C, 16'h0080};
  foreach (unmapped[i]) begin
    rd(unmapped[i], data, 1);
    expect_eq($sformatf("read of unmapped 0x%04h returns 0", unmapped[i]), data, 0);
    wr(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
  end
  for (int l = 0; l < 2; l++) rd_check(a_layer(l, 0), sh.layer_r[l][0], "layer unchanged by unmapped writes");

  $display("apb: writes to status registers fail");
  unmapped = '{16'h000, 16'h004, 16'h00C, 16'h010, 16'h014, 16'h018, 16'h01C, 16'h050, 16'h054,
               16'h058, 16'h05C};
  foreach (unmapped[i]) wr(unmapped[i], 32'h1234_5678, 4'hF, 1);
  rd_check(A_ID, 32'h4D44_5055, "ID after write");
  rd_check(A_ACTIVE_OWNERS, 32'hFF, "ACTIVE_OWNERS after write");

  $display("apb: tables");
  wr(a_clut(0, 5), 32'hAB12_3456);
  expect_eq("table write takes no wait state", last_waits, 0);
  rd_check(a_clut(0, 5), 32'h0012_3456, "CLUT0 entry 5");
  expect_eq("table read takes one wait state", last_waits, 1);
  wr(a_clut(0, 5), 32'h0065_4321, 4'h7, 1);
  wr(a_clut(0, 5), 32'h0065_4321, 4'h0, 1);
  rd_check(a_clut(0, 5), 32'h0012_3456, "CLUT0 entry 5 after partial writes");
  wr(a_clut(1, 0), 32'h00A0_B0C0);
  wr(a_clut(1, 255), 32'h0001_0203);
  rd_check(a_clut(1, 0), 32'h00A0_B0C0, "CLUT1 entry 0");
  rd_check(a_clut(1, 255), 32'h0001_0203, "CLUT1 entry 255");
  wr(a_scoef(0, 3, 2), 32'hFFFF_FE01);
  rd_check(a_scoef(0, 3, 2), 32'h201, "V0 scaler phase 3 H2");
  wr(a_scoef(2, 63, 11), 32'h3FF);
  rd_check(a_scoef(2, 63, 11), 32'h3FF, "WB scaler phase 63 V3");
  wr(a_scoef(1, 0, 8), 32'h155);
  rd_check(a_scoef(1, 0, 8), 32'h155, "V1 scaler phase 0 V0");
  rd_check(a_scoef(2, 63, 11), 32'h3FF, "WB scaler phase 63 V3 kept");
  wr(a_gamma(0, 1, 0), 32'hFFFF_FABC);
  rd_check(a_gamma(0, 1, 0), 32'hABC, "gamma 0 c1 entry 0");
  wr(a_gamma(1, 2, 1023), 32'hFFF);
  rd_check(a_gamma(1, 2, 1023), 32'hFFF, "gamma 1 c2 entry 1023");
  rd_check(a_gamma(0, 1, 0), 32'hABC, "gamma 0 c1 entry 0 kept");
  rd_check(a_clut(0, 5) | 16'h2, 32'h0012_3456, "table address bits 1:0 ignored");

  $display("apb: GO write of zero and START");
  wr(A_GO, 0);
  rd_check(A_GO, 0, "GO after writing 0");
  start_count = wb_start_count;
  wr(a_wb(19), 1);
  wait_cycles(2);
  expect_eq("START pulses once", wb_start_count, start_count + 1);
  wr(a_wb(19), 0);
  wr(a_wb(19), 1, 4'h0);
  wr(a_wb(19), 1, 4'hE);
  wait_cycles(2);
  expect_eq("START without bit 0 strobed", wb_start_count, start_count + 1);
  rd_check(a_wb(19), 0, "START reads 0");

  $display("apb: immediate registers with strobes");
  wr(A_QOS, 32'h0000_0A5C, 4'h1);
  rd_check(A_QOS, 32'hF5C, "QOS byte 0");
  expect_eq("QOS outputs", {vif.qos_write, vif.qos_urgent, vif.qos_normal}, 12'hF5C);
  wr(A_QOS, 32'h0000_0A5C, 4'h2);
  rd_check(A_QOS, 32'hA5C, "QOS byte 1");
  expect_eq("QOS outputs", {vif.qos_write, vif.qos_urgent, vif.qos_normal}, 12'hA5C);
  wr(A_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h5);
  rd_check(A_IRQ_ENABLE, 32'h00FF_00FF, "IRQ_ENABLE bytes 0 and 2");
  wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
  rd_check(A_IRQ_ENABLE, 32'h03FF_FFFF, "IRQ_ENABLE reserved bits");
endtask

// Interrupts, counters and status
task test_status();
  logic [31:0] data;
  bit [25:0] bit_of_input[$];

  wr(A_IRQ_ENABLE, 32'h3FF_FFFF);

  $display("status: every event input sets its interrupt");
  for (int n = 0; n < 18; n++) begin
    int b;
    @(negedge vif.clk);
    case (n)
      0: begin b = 8; vif.underflow_valid[0] = 1; vif.underflow_pixels[0] = 3; end
      1: begin b = 9; vif.underflow_valid[1] = 1; vif.underflow_pixels[1] = 1; end
      2, 3, 4, 5: begin b = 10 + n - 2; vif.bus_error[n-2] = 1; end
      6: begin b = 14; vif.wb_done = 1; end
      7: begin b = 15; vif.wb_overflow = 1; end
      8: begin b = 16; vif.wb_error = 1; end
      9: begin b = 17; vif.wb_skip = 1; end
      10, 11: begin b = 18 + n - 10; vif.crc_mismatch[n-10] = 1; end
      12, 13: begin b = 20 + n - 12; vif.frozen[n-12] = 1; end
      default: begin b = 22 + n - 14; vif.starved[n-14] = 1; end
    endcase
    @(negedge vif.clk);
    vif.underflow_valid = 0;
    vif.bus_error = 0;
    {vif.wb_done, vif.wb_overflow, vif.wb_error, vif.wb_skip} = 0;
    vif.crc_mismatch = 0;
    vif.frozen = 0;
    vif.starved = 0;
    expect_eq($sformatf("irq raised by bit %0d", b), vif.irq, 1);
    rd_check(A_IRQ_STATUS, 32'(1) << b, $sformatf("IRQ_STATUS bit %0d", b));
    wr(A_IRQ_STATUS, 32'(1) << b);
    rd_check(A_IRQ_STATUS, 0, "IRQ_STATUS cleared");
    expect_eq("irq low after clear", vif.irq, 0);
  end

  $display("status: underflow without pixels raises nothing");
  @(negedge vif.clk);
  vif.underflow_valid[0] = 1;
  vif.underflow_pixels[0] = 0;
  @(negedge vif.clk);
  vif.underflow_valid[0] = 0;
  rd_check(A_IRQ_STATUS, 0, "no interrupt for zero pixels");

  $display("status: disabled interrupts keep o_irq low");
  wr(A_IRQ_ENABLE, 32'h0);
  @(negedge vif.clk);
  vif.bus_error[2] = 1;
  @(negedge vif.clk);
  vif.bus_error[2] = 0;
  expect_eq("irq low while disabled", vif.irq, 0);
  wr(A_IRQ_ENABLE, 32'(1) << 12);
  expect_eq("irq high once enabled", vif.irq, 1);
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  wr(A_IRQ_ENABLE, 32'h3FF_FFFF);

  $display("status: an event in the cycle of its clear stays set");
  to_cycle(vif.cyc + 3);
  fork
    begin
      @(negedge vif.clk);
      vif.bus_error[3] = 1;
      vif.wb_skip = 1;
      @(negedge vif.clk);
      vif.bus_error[3] = 0;
      vif.wb_skip = 0;
    end
  join_none
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  rd_check(A_IRQ_STATUS, (32'(1) << 13) | (32'(1) << 17), "events in the clear cycle");
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);

  $display("status: underflow counters");
  wr(16'h030, 0);
  wr(16'h034, 0);
  rd_check(16'h030, 0, "UNDERFLOW_COUNT0 cleared");
  @(negedge vif.clk);
  vif.underflow_valid = 2'b11;
  vif.underflow_pixels[0] = 100;
  vif.underflow_pixels[1] = 7;
  @(negedge vif.clk);
  vif.underflow_pixels[0] = 50;
  vif.underflow_valid[1] = 0;
  @(negedge vif.clk);
  vif.underflow_valid = 0;
  rd_check(16'h030, 150, "UNDERFLOW_COUNT0");
  rd_check(16'h034, 7, "UNDERFLOW_COUNT1");
  wr(16'h034, 32'hFFFF_FFFF, 4'h0);
  rd_check(16'h034, 0, "UNDERFLOW_COUNT1 cleared by a write without strobes");
  @(negedge vif.clk);
  vif.underflow_valid[0] = 1;
  vif.underflow_pixels[0] = 16'hFFFF;
  repeat (65537) @(negedge vif.clk);
  vif.underflow_valid[0] = 0;
  rd_check(16'h030, 32'hFFFF_FFFF, "UNDERFLOW_COUNT0 saturates");
  @(negedge vif.clk);
  vif.underflow_valid[0] = 1;
  @(negedge vif.clk);
  vif.underflow_valid[0] = 0;
  rd_check(16'h030, 32'hFFFF_FFFF, "UNDERFLOW_COUNT0 stays saturated");
  to_cycle(vif.cyc + 3);
  fork
    begin
      @(negedge vif.clk);
      vif.underflow_valid[0] = 1;
      vif.underflow_pixels[0] = 9;
      @(negedge vif.clk);
      vif.underflow_valid[0] = 0;
    end
  join_none
  wr(16'h030, 0);
  rd_check(16'h030, 9, "event in the clear cycle is counted after the clear");

  $display("status: bus error counters");
  for (int l = 0; l < 4; l++) begin
    wr(16'h040 + 16'(4 * l), 0);
    repeat (l + 2) begin
      @(negedge vif.clk);
      vif.bus_error[l] = 1;
      @(negedge vif.clk);
      vif.bus_error[l] = 0;
    end
    rd_check(16'h040 + 16'(4 * l), l + 2, $sformatf("BUS_ERROR_COUNT%0d", l));
  end
  to_cycle(vif.cyc + 3);
  fork
    begin
      @(negedge vif.clk);
      vif.bus_error[1] = 1;
      @(negedge vif.clk);
      vif.bus_error[1] = 0;
    end
  join_none
  wr(16'h044, 0);
  rd_check(16'h044, 1, "bus error in the clear cycle");
  vif.force_bus_error = 1;
  @(negedge vif.clk);
  vif.force_bus_error = 0;
  repeat (3) begin
    @(negedge vif.clk);
    vif.bus_error[0] = 1;
    @(negedge vif.clk);
    vif.bus_error[0] = 0;
  end
  rd_check(16'h040, 32'hFFFF_FFFF, "BUS_ERROR_COUNT0 saturates");
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);

  $display("status: starvation counters");
  for (int l = 0; l < 4; l++) wr(16'h070 + 16'(4 * l), 0);
  for (int l = 0; l < 4; l++) begin
    for (int n = 0; n < l + 1; n++) begin
      @(negedge vif.clk);
      vif.starved[l] = 1;
      repeat (n + 1) @(negedge vif.clk);
      vif.starved[l] = 0;
    end
    rd_check(16'h070 + 16'(4 * l), l + 1, $sformatf("STARVE_COUNT%0d counts each starved run once", l));
  end
  rd_check(A_IRQ_STATUS, 32'hF << 22, "STARVE interrupts");
  wr(A_IRQ_STATUS, 32'hF << 22);
  @(negedge vif.clk);
  vif.starved[1] = 1;
  repeat (20) @(negedge vif.clk);
  rd_check(16'h074, 3, "a long starved run counts once");
  rd_check(A_IRQ_STATUS, 32'(1) << 23, "STARVE1 raised once");
  wr(A_IRQ_STATUS, 32'(1) << 23);
  rd_check(A_IRQ_STATUS, 0, "no second STARVE1 while the run lasts");
  vif.starved[1] = 0;
  wr(16'h074, 32'hFFFF_FFFF, 4'h0);
  rd_check(16'h074, 0, "STARVE_COUNT1 cleared by a write without strobes");
  to_cycle(vif.cyc + 3);
  fork
    begin
      @(negedge vif.clk);
      vif.starved[3] = 1;
      @(negedge vif.clk);
      vif.starved[3] = 0;
    end
  join_none
  wr(16'h07C, 0);
  rd_check(16'h07C, 1, "starvation in the clear cycle is counted after the clear");
  vif.force_starve = 1;
  @(negedge vif.clk);
  vif.force_starve = 0;
  repeat (3) begin
    @(negedge vif.clk);
    vif.starved[2] = 1;
    @(negedge vif.clk);
    vif.starved[2] = 0;
  end
  rd_check(16'h078, 32'hFFFF_FFFF, "STARVE_COUNT2 saturates");
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);

  $display("status: CRC results");
  @(negedge vif.clk);
  vif.crc_valid = 2'b01;
  vif.crc_result[0] = 32'hDEAD_BEEF;
  vif.crc_result[1] = 32'h1111_1111;
  @(negedge vif.clk);
  vif.crc_valid = 2'b10;
  vif.crc_result[1] = 32'hCAFE_F00D;
  @(negedge vif.clk);
  vif.crc_valid = 0;
  rd_check(16'h050, 32'hDEAD_BEEF, "CRC_RESULT0");
  rd_check(16'h054, 32'hCAFE_F00D, "CRC_RESULT1");

  $display("status: write-back status");
  wr(A_WB_STATUS, 32'h1F);
  vif.wb_busy = 1;
  rd_check(A_WB_STATUS, 1, "WB_STATUS busy");
  rd(A_COMMIT_STATUS, data);
  expect_eq("COMMIT_STATUS write-back busy", data[14], 1);
  @(negedge vif.clk);
  vif.wb_done = 1;
  vif.wb_error = 1;
  @(negedge vif.clk);
  vif.wb_done = 0;
  vif.wb_error = 0;
  rd_check(A_WB_STATUS, 32'hB, "WB_STATUS done and error");
  wr(A_WB_STATUS, 32'h3);
  rd_check(A_WB_STATUS, 32'h9, "WB_STATUS done cleared, busy kept");
  vif.wb_busy = 0;
  wr(A_WB_STATUS, 32'h1F);
  rd_check(A_WB_STATUS, 0, "WB_STATUS cleared");

  $display("status: port running and frame counts");
  vif.port_running = 2'b10;
  rd(A_COMMIT_STATUS, data);
  expect_eq("COMMIT_STATUS port running", data[13:12], 2'b10);
  vif.port_running = 0;
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  clear_monitors();
  for (int n = 0; n < 3; n++) begin
    pulse_commit(0, vif.cyc + 2);
    wait_cycles(3);
  end
  pulse_commit(1, vif.cyc + 2);
  wait_cycles(4);
  rd_check(16'h058, 3, "FRAME_COUNT0");
  rd_check(16'h05C, 1, "FRAME_COUNT1");
  rd_check(A_IRQ_STATUS, 32'hC0, "FRAME interrupts");
  expect_eq("frame starts of output 0", frame_start_cycle[0].size(), 3);
endtask

// Rule case on output 0: the reference decides, the directed expectation confirms
task rule_case(string name, int want_bit, int owner = 0);
  verdict_t v;
  logic [31:0] cause;
  logic [31:0] irq_bits;
  wr(A_GO, 32'(1) << owner);
  wait_cycles(CHECK_LATENCY + 4);
  v = ref_check();
  if (want_bit < 0) expect_eq({name, ": reference verdict good"}, v.cause[owner], 0);
  else expect_eq({name, ": reference sets the rule"}, v.cause[owner][want_bit], 1);
  check_pending_verdict(owner, name);
  if (v.cause[owner] != 0) begin
    if (owner < 2) pulse_commit(owner, vif.cyc + 2);
    else begin
      @(negedge vif.clk);
      vif.wb_busy = 0;
      @(negedge vif.clk);
      vif.wb_busy = 1;
    end
    wait_cycles(2);
    go_m[owner] = 0;
    rd(a_reject(owner), cause);
    expect_eq({name, ": REJECT_CAUSE"}, cause, (v.layers[owner] << 16) | v.cause[owner]);
    rd(A_IRQ_STATUS, irq_bits);
    expect_eq({name, ": REJECT interrupt"}, irq_bits[3+owner], 1);
    wr(A_IRQ_STATUS, irq_bits);
    rd_check(A_GO, {29'h0, go_m[2], go_m[1], go_m[0]}, {name, ": GO cleared"});
  end
  $display("rules: %-44s cause 0x%03h layers 0x%0h", name, v.cause[owner], v.layers[owner]);
endtask

task base_rules_program();
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  set_layer(2, NONE, 1, 0, 0, 0, 960, 540, 0, 0, 960, 540, 3840, 16, 8);
endtask

// Every checker rule at its limit and just past
task test_rules();
  bit all_owners[3] = '{1, 1, 1};
  base_rules_program();
  wr(A_GO, 1);
  settle_and_check("rules: base program committed", all_owners);
  vif.port_running[0] = 1;
  rule_case("base program", -1);

  // Timing
  set_timing(0, 3840, 4400, 4016, 4104, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HACT 3840", -1);
  set_timing(0, 3842, 4400, 4016, 4104, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HACT 3842", R_TIMING);
  set_timing(0, 2, 128, 2, 4, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HACT 2, HTOTAL 128, HSYNC_START = HACT", -1);
  set_timing(0, 0, 128, 2, 4, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HACT 0", R_TIMING);
  set_timing(0, 2, 126, 2, 4, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HTOTAL 126", R_TIMING);
  set_timing(0, 1920, 1922, 1920, 1922, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HTOTAL = HACT + 2, HSYNC_END = HTOTAL", -1);
  set_timing(0, 1920, 1920, 1920, 1920, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HTOTAL = HACT", R_TIMING);
  set_timing(0, 1921, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HACT odd", R_TIMING);
  set_timing(0, 1920, 2202, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HTOTAL even and not 2200", -1);
  set_timing(0, 1920, 2201, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HTOTAL odd", R_TIMING);
  set_timing(0, 1920, 2200, 2009, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HSYNC_START odd", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2053, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HSYNC_END odd", R_TIMING);
  set_timing(0, 1920, 2200, 1918, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HSYNC_START < HACT", R_TIMING);
  set_timing(0, 1920, 2200, 2052, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HSYNC_END = HSYNC_START", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2202, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("HSYNC_END > HTOTAL", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 1, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("VACT 1", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 0, 1125, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("VACT 0", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1084, 1081, 1082, 0, 1080, 3333, 0);
  rule_case("VACT = VTOTAL0 - 4", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1080, 1084, 1089, 0, 1100, 3333, 0);
  rule_case("VACT = VTOTAL0", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1084, 0, 1100, 3333, 0);
  rule_case("VSYNC_END = VSYNC_START", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1125, 0, 1100, 3333, 0);
  rule_case("VSYNC_END = VTOTAL0", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1126, 0, 1100, 3333, 0);
  rule_case("VSYNC_END > VTOTAL0", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 960, 0);
  rule_case("LINE_BUDGET = HACT / 2", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 959, 0);
  rule_case("LINE_BUDGET < HACT / 2", R_TIMING);

  // Commit line
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1080, 3333, 0);
  rule_case("commit line = VACT", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1079, 3333, 0);
  rule_case("commit line = VACT - 1", R_COMMIT_LINE);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1121, 3333, 0);
  rule_case("commit line = VTOTAL0 - 4", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1122, 3333, 0);
  rule_case("commit line = VTOTAL0 - 3", R_COMMIT_LINE);
  wr(a_layer(0, L_CROP_SIZE), {16'd540, 16'd1920});
  wr(a_layer(0, L_WIN_SIZE), {16'd540, 16'd1920});
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1103, 3333, 1);
  rule_case("interlaced, commit line = VTOTAL0 + VACT + 1", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1102, 3333, 1);
  rule_case("interlaced, commit line - VTOTAL1 < VACT", R_COMMIT_LINE);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 563, 542, 547, 562, 1103, 3333, 1);
  rule_case("interlaced, commit line = VTOTAL0 + VACT", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 563, 542, 547, 562, 1102, 3333, 1);
  rule_case("interlaced, commit line < VTOTAL0 + VACT", R_COMMIT_LINE);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1121, 3333, 1);
  rule_case("interlaced, commit line = VTOTAL0 + VTOTAL1 - 4", -1);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1122, 3333, 1);
  rule_case("interlaced, commit line past VTOTAL0 + VTOTAL1 - 4", R_COMMIT_LINE);
  set_timing(0, 1920, 2202, 2008, 2052, 540, 562, 542, 547, 563, 1110, 3333, 1);
  rule_case("interlaced, HTOTAL not a multiple of 4", R_TIMING);
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 540, 1110, 3333, 1);
  rule_case("interlaced, VTOTAL1 = VACT", R_TIMING);
  set_1080p(0);
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd1920});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd1920});

  // Format
  wr(a_layer(0, L_FORMAT), 9);
  rule_case("G0 INDEX8", -1);
  wr(a_layer(0, L_FORMAT), 10);
  rule_case("G0 UYVY", R_FORMAT);
  wr(a_layer(0, L_FORMAT), 15);
  rule_case("G0 undefined format 15", R_FORMAT);
  wr(a_layer(0, L_FORMAT), 0);
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);
  rule_case("V0 ARGB8888", -1);
  wr(a_layer(2, L_FORMAT), 9);
  rule_case("V0 INDEX8", R_FORMAT);
  wr(a_layer(2, L_FORMAT), 31);
  rule_case("V0 undefined format 31", R_FORMAT);
  wr(a_layer(2, L_FORMAT), 14);
  wr(a_layer(2, L_PITCH), {16'd1920, 16'd1920});
  wr(a_layer(2, L_RING1), {18'h0, 6'd4, 2'h0, 6'd24});
  wr(a_layer(2, L_THRESH1), 32'h0004_0804);
  rule_case("V0 P010", -1);
  wr(a_layer(2, L_CTRL), 32'h00FF_0014);
  rule_case("V0 P010 with FIELD_FETCH", R_FORMAT);
  wr(a_layer(2, L_FORMAT), 12);
  rule_case("V0 NV12 with FIELD_FETCH", R_FORMAT);
  wr(a_layer(2, L_FORMAT), 13);
  rule_case("V0 NV21 with FIELD_FETCH", R_FORMAT);
  wr(a_layer(2, L_FORMAT), 14);
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);

  // Scale
  wr(a_layer(2, L_FORMAT), 32'h400);
  wr(a_layer(2, L_PITCH), {16'd3840, 16'd3840});
  wr(a_layer(2, L_WIN_SIZE), {16'd1080, 16'd1920});
  wr(a_layer(2, L_HSTEP), 32'h1000);
  wr(a_layer(2, L_VSTEP), 32'h1000);
  rule_case("V0 steps 0x1000", -1);
  wr(a_layer(2, L_HSTEP), 32'hFFF);
  rule_case("V0 HSTEP 0xFFF", R_SCALE);
  wr(a_layer(2, L_HSTEP), 32'h40000);
  wr(a_layer(2, L_VSTEP), 32'h40000);
  rule_case("V0 steps 0x40000", -1);
  wr(a_layer(2, L_VSTEP), 32'h40001);
  rule_case("V0 VSTEP 0x40001", R_SCALE);
  wr(a_layer(2, L_VSTEP), 32'hFFF);
  rule_case("V0 VSTEP 0xFFF", R_SCALE);
  wr(a_layer(2, L_HSTEP), 32'h40001);
  wr(a_layer(2, L_VSTEP), 32'h10000);
  rule_case("V0 HSTEP 0x40001", R_SCALE);
  wr(a_layer(2, L_HSTEP), 32'h10000);
  wr(a_layer(2, L_CTRL), 32'h00FF_0014);
  rule_case("V0 FIELD_FETCH with SCALE_EN", R_SCALE);
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);
  wr(a_layer(2, L_FORMAT), 0);
  rule_case("V0 window differs from crop without scaling", R_SCALE);
  wr(a_layer(2, L_WIN_SIZE), {16'd540, 16'd960});
  rule_case("V0 window equals crop", -1);

  // Pitch
  wr(a_layer(0, L_PITCH), {16'd7680, 16'd7648});
  rule_case("G0 pitch 7648 for 7680 bytes", R_PITCH);
  wr(a_layer(0, L_CROP_POS), {16'd0, 16'd8});
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7712});
  rule_case("G0 crop at 8, pitch 7712", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});
  rule_case("G0 crop at 8, pitch 7680", R_PITCH);
  wr(a_layer(0, L_CROP_POS), 0);
  wr(a_layer(0, L_FORMAT), 4);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd5760});
  rule_case("G0 RGB888, pitch 5760", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd5728});
  rule_case("G0 RGB888, pitch 5728", R_PITCH);
  wr(a_layer(0, L_FORMAT), 0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});
  for (int f = 10; f <= 14; f++) begin
    int s;
    int w;
    s = (f == 14) ? 2 : 1;
    wr(a_layer(2, L_FORMAT), f);
    wr(a_layer(2, L_RING1), {18'h0, 6'd4, 2'h0, 6'd24});
    wr(a_layer(2, L_THRESH1), 32'h0004_0804);
    // The last pixel's chroma sample decides the limit
    w = (f <= 11) ? 16 : (f == 14 ? 16 : 32);
    wr(a_layer(2, L_CROP_SIZE), {16'd8, 16'(w)});
    wr(a_layer(2, L_WIN_SIZE), {16'd8, 16'(w)});
    wr(a_layer(2, L_PITCH), {16'd32, (f <= 11) ? 16'd32 : 16'd64});
    rule_case($sformatf("V0 format %0d at the pitch", f), -1);
    wr(a_layer(2, L_CROP_SIZE), {16'd8, 16'(w + 1)});
    wr(a_layer(2, L_WIN_SIZE), {16'd8, 16'(w + 1)});
    rule_case($sformatf("V0 format %0d one pixel past the pitch", f), R_PITCH);
  end

  // Alignment
  wr(a_layer(2, L_FORMAT), 12);
  wr(a_layer(2, L_CROP_SIZE), {16'd8, 16'd32});
  wr(a_layer(2, L_WIN_SIZE), {16'd8, 16'd32});
  wr(a_layer(2, L_PITCH), {16'd64, 16'd64});
  rule_case("V0 NV12 aligned", -1);
  wr(a_layer(2, L_BASE1), 32'h0080_0010);
  rule_case("V0 NV12 chroma base misaligned", R_ALIGN);
  wr(a_layer(2, L_BASE1), 32'h0080_0000);
  wr(a_layer(2, L_PITCH), {16'd80, 16'd64});
  rule_case("V0 NV12 chroma pitch misaligned", R_ALIGN);
  wr(a_layer(2, L_PITCH), {16'd64, 16'd64});
  wr(a_layer(0, L_BASE0), 32'h0010_0008);
  rule_case("G0 base misaligned", R_ALIGN);
  wr(a_layer(0, L_BASE0), 32'h0010_0000);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7696});
  rule_case("G0 pitch misaligned", R_ALIGN);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});
  wr(a_layer(2, L_CTRL), 32'h00FF_0007);

  // Fetch budget
  wr(a_layer(0, L_BUDGET), 7680);
  rule_case("G0 fetch budget 7680", -1);
  wr(a_layer(0, L_BUDGET), 7679);
  rule_case("G0 fetch budget 7679", R_FETCH);
  wr(a_layer(0, L_CROP_POS), {16'd0, 16'd1});
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7712});
  wr(a_layer(0, L_BUDGET), 7712);
  rule_case("G0 crop at 1 fetches 241 beats", -1);
  wr(a_layer(0, L_BUDGET), 7711);
  rule_case("G0 crop at 1 over budget", R_FETCH);
  wr(a_layer(0, L_CROP_POS), 0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});
  wr(a_layer(0, L_BUDGET), 32'hF_FFFF);
  set_layer(2, 0, 1, 12, 0, 0, 1920, 1080, 0, 0, 960, 540, 1920, 16, 8, 1, 'h20000, 'h20000);
  wr(a_layer(2, L_BUDGET), 5760);
  rule_case("V0 NV12 halved, two luma rows and one chroma row", -1);
  wr(a_layer(2, L_BUDGET), 5759);
  rule_case("V0 NV12 halved over budget", R_FETCH);

  // Line work: a 3840-wide surface scaled to 960 with four rows per line
  set_timing(0, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 1920, 0);
  set_layer(2, 0, 1, 5, 0, 0, 3840, 2160, 0, 0, 960, 540, 7680, 16, 8, 1, 'h40000, 'h40000);
  rule_case("V0 quarter scale at budget 1920", -1);
  wr(a_out(0, 7), 1919);
  rule_case("V0 quarter scale at budget 1919", R_WORK);

  // Line work of a four-byte format, four pixels a cycle
  set_layer(2, 0, 1, 0, 0, 0, 3840, 2160, 0, 0, 960, 540, 15360, 16, 8, 1, 'h40000, 'h40000);
  wr(a_out(0, 7), 3840);
  rule_case("V0 ARGB8888 quarter scale at budget 3840", -1);
  wr(a_out(0, 7), 3839);
  rule_case("V0 ARGB8888 quarter scale at budget 3839", R_WORK);
  set_1080p(0);
  set_layer(2, NONE, 1, 0, 0, 0, 960, 540, 0, 0, 960, 540, 3840, 16, 8);

  // Window
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd0});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd0});
  rule_case("G0 crop width 0", R_WINDOW);
  set_layer(0, 0, 0, 9, 0, 0, 3840, 1080, 0, 0, 3840, 1080, 3840, 0, 8);
  rule_case("G0 INDEX8 crop width 3840", -1);
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd3841});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd3841});
  rule_case("G0 crop width 3841", R_WINDOW);
  set_gfx_full(0, 0, 0, 0);
  wr(a_layer(0, L_CROP_POS), {16'd64455, 16'd0});
  rule_case("G0 CROP_Y + CROP_H = 65535", -1);
  wr(a_layer(0, L_CROP_POS), {16'd64456, 16'd0});
  rule_case("G0 CROP_Y + CROP_H = 65536", R_WINDOW);

  // A field-fetched crop spans twice its rows
  wr(a_layer(0, L_CTRL), 32'h00FF_0010);
  wr(a_layer(0, L_CROP_POS), {16'd63375, 16'd0});
  rule_case("G0 FIELD_FETCH, CROP_Y + 2 CROP_H = 65535", -1);
  wr(a_layer(0, L_CROP_POS), {16'd63376, 16'd0});
  rule_case("G0 FIELD_FETCH, CROP_Y + 2 CROP_H = 65536", R_WINDOW);
  wr(a_layer(0, L_CROP_POS), {16'd60000, 16'd0});
  wr(a_layer(0, L_CROP_SIZE), {16'd5000, 16'd1920});
  wr(a_layer(0, L_WIN_POS), {-16'sd4000, 16'd0});
  wr(a_layer(0, L_WIN_SIZE), {16'd5000, 16'd1920});
  rule_case("G0 FIELD_FETCH, CROP_Y 60000, CROP_H 5000 clipped at the top", R_WINDOW);
  set_gfx_full(0, 0, 0, 0);
  wr(a_layer(0, L_CROP_POS), {16'd0, 16'd63616});
  rule_case("G0 CROP_X + CROP_W = 65536", R_WINDOW);
  wr(a_layer(0, L_CROP_POS), 0);
  wr(a_layer(0, L_WIN_POS), {16'd0, 16'd30847});
  rule_case("G0 WIN_X + WIN_W = 32767", -1);
  wr(a_layer(0, L_WIN_POS), {16'd0, 16'd30848});
  rule_case("G0 WIN_X + WIN_W = 32768", R_WINDOW);
  wr(a_layer(0, L_WIN_POS), {16'd31687, 16'd0});
  rule_case("G0 WIN_Y + WIN_H = 32767", -1);
  wr(a_layer(0, L_WIN_POS), {16'd31688, 16'd0});
  rule_case("G0 WIN_Y + WIN_H = 32768", R_WINDOW);
  wr(a_layer(0, L_WIN_POS), 0);
  wr(a_layer(0, L_CROP_SIZE), {16'd0, 16'd1920});
  wr(a_layer(0, L_WIN_SIZE), {16'd0, 16'd1920});
  rule_case("G0 heights 0", R_WINDOW);
  set_gfx_full(0, 0, 0, 0);

  // Ownership
  set_gfx_full(1, 0, 0, 8);
  rule_case("G0 and G1 share ZORDER 0", R_OWNER);
  wr(a_layer(1, L_CTRL), 32'h00FF_0004);
  rule_case("G1 on ZORDER 1", -1);

  // Rings
  wr(a_layer(1, L_RING0), {18'h0, 6'd8, 2'h0, 6'd7});
  rule_case("G1 ring overlaps G0 by one segment", R_RINGS);
  wr(a_layer(1, L_RING0), {18'h0, 6'd8, 2'h0, 6'd40});
  rule_case("G1 ring ends at segment 48", -1);
  wr(a_layer(1, L_RING0), {18'h0, 6'd8, 2'h0, 6'd41});
  rule_case("G1 ring ends past segment 48", R_RINGS);
  wr(a_layer(1, L_RING0), {18'h0, 6'd0, 2'h0, 6'd20});
  wr(a_layer(1, L_THRESH0), 0);
  rule_case("G1 ring size 0", R_RINGS);
  wr(a_layer(1, L_RING0), {18'h0, 6'd8, 2'h0, 6'd8});

  // Thresholds
  wr(a_layer(1, L_THRESH0), 32'h0020_2020);
  rule_case("G1 HIGH = 4 x SIZE, LOW = HIGH, URGENT = LOW", -1);
  wr(a_layer(1, L_THRESH0), 32'h0021_2121);
  rule_case("G1 HIGH = 4 x SIZE + 1", R_THRESH);
  wr(a_layer(1, L_THRESH0), 32'h0010_1011);
  rule_case("G1 LOW > HIGH", R_THRESH);
  wr(a_layer(1, L_THRESH0), 32'h0011_1010);
  rule_case("G1 URGENT > LOW", R_THRESH);
  wr(a_layer(1, L_CTRL), 32'h00FF_0003);
  rule_case("G1 released to none", -1);
  vif.port_running[0] = 0;
endtask

// Rule case of output 0 with the cause and layers that the specification gives
task exact_rule_case(string name, int unsigned want, int unsigned want_layers);
  verdict_t v;
  logic [31:0] cause;
  logic [31:0] irq_bits;
  logic [31:0] status;
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 4);
  v = ref_check();
  expect_eq({name, ": reference cause"}, v.cause[0], want);
  expect_eq({name, ": reference layers"}, v.layers[0], want_layers);
  rd(A_COMMIT_STATUS, status);
  expect_eq({name, ": verdict ready"}, status[0], 1);
  expect_eq({name, ": verdict good"}, status[4], want == 0);

  // Reject at the next commit-line event
  pulse_commit(0, vif.cyc + 2);
  wait_cycles(2);
  go_m[0] = 0;
  rd(a_reject(0), cause);
  expect_eq({name, ": REJECT_CAUSE"}, cause, (want_layers << 16) | want);
  rd(A_IRQ_STATUS, irq_bits);
  expect_eq({name, ": REJECT interrupt"}, irq_bits[3], 1);
  wr(A_IRQ_STATUS, irq_bits);
  rd_check(A_GO, {29'h0, go_m[2], go_m[1], go_m[0]}, {name, ": GO cleared"});
  $display("undefined_fmt: %-52s cause 0x%04h layers 0x%0h, expected 0x%04h layers 0x%0h", name,
           cause[15:0], cause[19:16], want, want_layers);
endtask

// An undefined format uses no plane: rule 2 always, never 4 to 7, 10, 11 or 13,
// and 3, 8, 9 and 12 as usual. Each case follows a control with a defined format
// that the same program makes fail the plane or budget rule.
task test_undefined_fmt();
  bit all_owners[3] = '{1, 1, 1};
  int unsigned fmt_bit;
  int g0;
  int v0;
  fmt_bit = 1 << R_FORMAT;
  g0 = 1 << 0;
  v0 = 1 << 2;

  base_rules_program();
  wr(A_GO, 1);
  settle_and_check("undefined_fmt: base program committed", all_owners);
  vif.port_running[0] = 1;

  $display("undefined_fmt: full-screen graphics layer G0");
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15", fmt_bit, g0);
  wr(a_layer(0, L_FORMAT), 31);
  exact_rule_case("G0 format 31", fmt_bit, g0);

  // Pitch too small
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7648});
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, pitch 7648", R_PITCH);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, pitch 7648", fmt_bit, g0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd0});
  exact_rule_case("G0 format 15, pitch 0", fmt_bit, g0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});

  // Base and pitch off the grid
  wr(a_layer(0, L_BASE0), 32'h0010_0008);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, base 8 off 32", R_ALIGN);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, base 8 off 32", fmt_bit, g0);
  wr(a_layer(0, L_BASE0), 32'h0010_0000);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7688});
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, pitch 7688", R_ALIGN);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, pitch 7688", fmt_bit, g0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd7680});

  // Fetch budget
  wr(a_layer(0, L_BUDGET), 7679);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, fetch budget 7679", R_FETCH);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, fetch budget 7679", fmt_bit, g0);
  wr(a_layer(0, L_BUDGET), 0);
  exact_rule_case("G0 format 15, fetch budget 0", fmt_bit, g0);
  wr(a_layer(0, L_BUDGET), 32'hF_FFFF);

  // Line work: the output's own budget below HACT / 2 also fails rule 0
  wr(a_out(0, 7), 959);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, LINE_BUDGET 959", R_WORK);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, LINE_BUDGET 959", (1 << R_TIMING) | fmt_bit, g0);
  set_1080p(0);

  // Rings and thresholds
  wr(a_layer(0, L_RING0), {18'h0, 6'd0, 2'h0, 6'd0});
  wr(a_layer(0, L_THRESH0), 0);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, ring size 0", R_RINGS);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, ring size 0", fmt_bit, g0);
  wr(a_layer(0, L_RING0), {18'h0, 6'd8, 2'h0, 6'd41});
  wr(a_layer(0, L_THRESH0), 32'h0008_1008);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, ring past segment 48", R_RINGS);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, ring past segment 48", fmt_bit, g0);
  wr(a_layer(0, L_RING0), {18'h0, 6'd8, 2'h0, 6'd0});
  wr(a_layer(0, L_THRESH0), 32'h0021_2121);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, HIGH = 4 x SIZE + 1", R_THRESH);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, HIGH = 4 x SIZE + 1", fmt_bit, g0);
  wr(a_layer(0, L_THRESH0), 32'h0011_1010);
  exact_rule_case("G0 format 15, URGENT > LOW", fmt_bit, g0);
  wr(a_layer(0, L_THRESH0), 32'h0008_1008);

  // A ring that no plane uses overlaps nothing
  set_gfx_full(1, 0, 1, 4);
  wr(a_layer(0, L_FORMAT), 0);
  rule_case("G0 ARGB8888, G1 ring overlapping", R_RINGS);
  wr(a_layer(0, L_FORMAT), 15);
  exact_rule_case("G0 format 15, G1 ring overlapping", fmt_bit, g0);

  // Ownership as usual
  wr(a_layer(1, L_CTRL), 32'h00FF_0000);
  wr(a_layer(1, L_RING0), {18'h0, 6'd8, 2'h0, 6'd8});
  exact_rule_case("G0 format 15, G1 on the same ZORDER", fmt_bit | (1 << R_OWNER), g0 | (1 << 1));
  wr(a_layer(1, L_CTRL), 32'h00FF_0007);

  // Scale and window as usual
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd1919});
  exact_rule_case("G0 format 15, window differs from crop", fmt_bit | (1 << R_SCALE), g0);
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd0});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd0});
  exact_rule_case("G0 format 15, crop width 0", fmt_bit | (1 << R_WINDOW), g0);
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd3841});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd3841});
  exact_rule_case("G0 format 15, crop width 3841", fmt_bit | (1 << R_WINDOW), g0);
  wr(a_layer(0, L_CROP_SIZE), {16'd1080, 16'd1920});
  wr(a_layer(0, L_WIN_SIZE), {16'd1080, 16'd1920});

  // Rotation as usual
  wr(a_layer(0, L_FORMAT), 32'h200F);
  exact_rule_case("G0 format 15, ROTATION 2", fmt_bit | (1 << R_ROTATION), g0);

  $display("undefined_fmt: graphics layer G0 rotated 90");
  set_layer(0, 0, 0, 0, 0, 0, 64, 1024, 0, 0, 1024, 64, 32, 0, 8, 0, 'h10000, 'h10000, 0, 0, 1);
  set_rings(0, 0, 7);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd31});
  wr(a_layer(0, L_BASE0), sh.layer_r[0][L_BASE0] + 64);
  wr(a_layer(0, L_BUDGET), 0);
  rule_case("G0 ARGB8888 90, pitch, base, fetch budget and strips", R_STRIPS);
  wr(a_layer(0, L_FORMAT), 32'h100F);
  exact_rule_case("G0 format 15 90, pitch, base, fetch budget and strips", fmt_bit, g0);
  set_gfx_full(0, 0, 0, 0);

  $display("undefined_fmt: video layer V0 scaled down 1/4 from 3840 x 2160");
  set_layer(2, 0, 1, 0, 0, 0, 3840, 2160, 0, 0, 960, 540, 15360, 16, 8, 1, 'h40000, 'h40000);
  wr(a_out(0, 7), 3840);
  rule_case("V0 ARGB8888 at LINE_BUDGET 3840", -1);
  wr(a_out(0, 7), 3839);
  rule_case("V0 ARGB8888 at LINE_BUDGET 3839", R_WORK);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15 at LINE_BUDGET 3839", fmt_bit, v0);
  wr(a_out(0, 7), 960);
  wr(a_layer(2, L_FORMAT), 32'h405);
  rule_case("V0 RGB565 at LINE_BUDGET 960", R_WORK);
  for (int f = 15; f <= 31; f += 8) begin
    wr(a_layer(2, L_FORMAT), 32'h400 | 32'(f));
    exact_rule_case($sformatf("V0 format %0d at LINE_BUDGET 960", f), fmt_bit, v0);
  end
  wr(a_out(0, 7), 3840);

  // Fetch budget: 15360 bytes in each of four rows
  wr(a_layer(2, L_BUDGET), 61440);
  wr(a_layer(2, L_FORMAT), 32'h400);
  rule_case("V0 ARGB8888 at fetch budget 61440", -1);
  wr(a_layer(2, L_BUDGET), 61439);
  rule_case("V0 ARGB8888 at fetch budget 61439", R_FETCH);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15 at fetch budget 61439", fmt_bit, v0);
  wr(a_layer(2, L_BUDGET), 0);
  exact_rule_case("V0 format 15 at fetch budget 0", fmt_bit, v0);
  wr(a_layer(2, L_BUDGET), 32'hF_FFFF);

  // Pitch too small, on either plane
  wr(a_layer(2, L_PITCH), {16'd15360, 16'd15328});
  wr(a_layer(2, L_FORMAT), 32'h400);
  rule_case("V0 ARGB8888, pitch 15328", R_PITCH);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, pitch 15328", fmt_bit, v0);
  wr(a_layer(2, L_PITCH), {16'd32, 16'd3840});
  wr(a_layer(2, L_FORMAT), 32'h40C);
  rule_case("V0 NV12, chroma pitch 32", R_PITCH);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, chroma pitch 32", fmt_bit, v0);
  wr(a_layer(2, L_PITCH), {16'd15360, 16'd15360});

  // Bases off the grid
  wr(a_layer(2, L_BASE0), sh.layer_r[2][L_BASE0] + 8);
  wr(a_layer(2, L_FORMAT), 32'h400);
  rule_case("V0 ARGB8888, base 8 off 32", R_ALIGN);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, base 8 off 32", fmt_bit, v0);
  wr(a_layer(2, L_BASE0), sh.layer_r[2][L_BASE0] - 8);
  wr(a_layer(2, L_BASE1), sh.layer_r[2][L_BASE1] + 16);
  wr(a_layer(2, L_FORMAT), 32'h40C);
  rule_case("V0 NV12, chroma base 16 off 32", R_ALIGN);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, chroma base 16 off 32", fmt_bit, v0);
  wr(a_layer(2, L_BASE1), sh.layer_r[2][L_BASE1] - 16);

  // Chroma ring and thresholds
  wr(a_layer(2, L_RING1), {18'h0, 6'd0, 2'h0, 6'd24});
  wr(a_layer(2, L_THRESH1), 0);
  wr(a_layer(2, L_FORMAT), 32'h40C);
  rule_case("V0 NV12, chroma ring size 0", R_RINGS);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, chroma ring size 0", fmt_bit, v0);
  wr(a_layer(2, L_RING1), {18'h0, 6'd4, 2'h0, 6'd24});
  wr(a_layer(2, L_THRESH1), 32'h0005_0404);
  wr(a_layer(2, L_FORMAT), 32'h40C);
  rule_case("V0 NV12, chroma URGENT > LOW", R_THRESH);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  exact_rule_case("V0 format 15, chroma URGENT > LOW", fmt_bit, v0);
  wr(a_layer(2, L_THRESH1), 32'h0004_0804);

  // Everything a plane would break at once
  wr(a_out(0, 7), 960);
  wr(a_layer(2, L_BUDGET), 0);
  wr(a_layer(2, L_PITCH), {16'd8, 16'd8});
  wr(a_layer(2, L_BASE0), sh.layer_r[2][L_BASE0] + 4);
  wr(a_layer(2, L_BASE1), sh.layer_r[2][L_BASE1] + 4);
  wr(a_layer(2, L_RING0), {18'h0, 6'd0, 2'h0, 6'd47});
  wr(a_layer(2, L_RING1), {18'h0, 6'd8, 2'h0, 6'd45});
  wr(a_layer(2, L_THRESH0), 32'hFFFF_FFFF);
  wr(a_layer(2, L_THRESH1), 32'hFFFF_FFFF);
  exact_rule_case("V0 format 15, every plane and budget rule broken", fmt_bit, v0);
  wr(a_layer(2, L_FORMAT), 32'h40C);
  rule_case("V0 NV12, every plane and budget rule broken", R_WORK);

  // Scale and window as usual
  set_1080p(0);
  set_layer(2, 0, 1, 15, 0, 0, 3840, 2160, 0, 0, 960, 540, 15360, 16, 8, 1, 'h40000, 'h40000);
  exact_rule_case("V0 format 15, quarter scale, program otherwise good", fmt_bit, v0);
  wr(a_layer(2, L_HSTEP), 32'hFFF);
  exact_rule_case("V0 format 15, HSTEP 0xFFF", fmt_bit | (1 << R_SCALE), v0);
  wr(a_layer(2, L_HSTEP), 32'h40000);
  wr(a_layer(2, L_CTRL), 32'h00FF_0014);
  exact_rule_case("V0 format 15, FIELD_FETCH with SCALE_EN", fmt_bit | (1 << R_SCALE), v0);
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);
  wr(a_layer(2, L_FORMAT), 15);
  exact_rule_case("V0 format 15, window differs from crop", fmt_bit | (1 << R_SCALE), v0);
  wr(a_layer(2, L_FORMAT), 32'h40F);
  wr(a_layer(2, L_CROP_SIZE), {16'd0, 16'd3840});
  exact_rule_case("V0 format 15, crop height 0", fmt_bit | (1 << R_WINDOW), v0);
  wr(a_layer(2, L_CROP_SIZE), {16'd2160, 16'd3840});
  wr(a_layer(2, L_WIN_POS), {16'd0, 16'd31808});
  exact_rule_case("V0 format 15, WIN_X + WIN_W = 32768", fmt_bit | (1 << R_WINDOW), v0);
  wr(a_layer(2, L_WIN_POS), 0);

  // Line work of the visible width: full screen, unscaled, budget below HACT / 2
  wr(a_layer(0, L_CTRL), 32'h00FF_0003);
  set_layer(2, 0, 1, 0, 0, 0, 1920, 1080, 0, 0, 1920, 1080, 7680, 16, 8);
  wr(a_out(0, 7), 959);
  rule_case("V0 ARGB8888 full screen, LINE_BUDGET 959", R_WORK);
  wr(a_layer(2, L_FORMAT), 15);
  exact_rule_case("V0 format 15 full screen, LINE_BUDGET 959", (1 << R_TIMING) | fmt_bit, v0);
  set_1080p(0);
  wr(a_layer(0, L_CTRL), 32'h00FF_0000);

  $display("undefined_fmt: video layer V0 rotated 90 and scaled down 1/4");
  set_layer(2, 0, 1, 0, 0, 0, 2160, 3840, 0, 0, 960, 540, 1080, 16, 8, 1, 'h40000, 'h40000, 0, 0,
            1);
  wr(a_out(0, 7), 960);
  rule_case("V0 ARGB8888 90, LINE_BUDGET 960", R_WORK);
  rule_case("V0 ARGB8888 90, ring of 8 segments", R_STRIPS);
  wr(a_layer(2, L_FORMAT), 32'h140F);
  exact_rule_case("V0 format 15 90, LINE_BUDGET 960, ring of 8 segments", fmt_bit, v0);
  wr(a_layer(2, L_BUDGET), 0);
  wr(a_layer(2, L_PITCH), {16'd0, 16'd0});
  wr(a_layer(2, L_BASE0), sh.layer_r[2][L_BASE0] + 32);
  exact_rule_case("V0 format 15 90, fetch budget 0, pitch 0, base 32 off 128", fmt_bit, v0);

  // Back to the base program
  set_1080p(0);
  set_layer(2, NONE, 1, 0, 0, 0, 960, 540, 0, 0, 960, 540, 3840, 16, 8);
  vif.port_running[0] = 0;
endtask

// Write-back's own rules
task test_wb_rules();
  bit all_owners[3] = '{1, 1, 1};
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("wb_rules: output 0 committed", all_owners);
  vif.wb_busy = 1;
  set_wb(0, 0, 1920, 1080, 7680);
  rule_case("blender 0, ARGB8888 full size", -1, 2);
  set_wb(6, 0, 1920, 1080, 7680);
  rule_case("source 6", 0, 2);
  set_wb(1, 0, 1920, 1080, 7680);
  rule_case("blender of a disabled output", 0, 2);
  set_wb(4, 0, 1920, 1080, 7680);
  rule_case("layer V0 not owned by write-back", 0, 2);
  set_layer(2, WB, 0, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 20, 8);
  set_wb(4, 0, 640, 480, 2560);
  rule_case("layer V0 owned by write-back", -1, 2);
  set_wb(4, 0, 640, 481, 2560);
  rule_case("layer V0 size mismatch", R_SCALE, 2);
  wr(a_wb(0), 32'h29);
  wr(a_wb(6), 32'h1000);
  wr(a_wb(7), 32'h40000);
  rule_case("scaled, steps at the limits", -1, 2);
  wr(a_wb(6), 32'hFFF);
  rule_case("scaled, HSTEP 0xFFF", R_SCALE, 2);
  wr(a_wb(6), 32'h1000);
  wr(a_wb(7), 32'h40001);
  rule_case("scaled, VSTEP 0x40001", R_SCALE, 2);
  set_layer(2, NONE, 0, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 20, 8);
  set_wb(0, 4, 1920, 1080, 5760);
  rule_case("format RGB888", R_FORMAT, 2);
  set_wb(0, 5, 1920, 1080, 3840);
  rule_case("RGB565 at the pitch", -1, 2);
  set_wb(0, 5, 1920, 1080, 3808);
  rule_case("RGB565 past the pitch", R_PITCH, 2);
  set_wb(0, 10, 1920, 1080, 3840);
  rule_case("UYVY at the pitch", -1, 2);
  set_wb(0, 12, 1920, 1080, 1920);
  rule_case("NV12 at the pitch", -1, 2);
  wr(a_wb(4), {16'd1888, 16'd1920});
  rule_case("NV12 chroma past its pitch", R_PITCH, 2);
  set_wb(0, 14, 1920, 1080, 3840);
  rule_case("P010 at the pitch", -1, 2);
  wr(a_wb(3), 32'h0280_0004);
  rule_case("P010 chroma base misaligned", R_ALIGN, 2);
  set_wb(0, 0, 1920, 1080, 7680);
  wr(a_wb(2), 32'h0200_0020);
  rule_case("ARGB8888 base aligned to 32", -1, 2);
  wr(a_wb(4), {16'd0, 16'd7696});
  rule_case("ARGB8888 pitch misaligned", R_ALIGN, 2);
  set_wb(0, 0, 1921, 1080, 7712);
  rule_case("size differs from output 0", R_SCALE, 2);
  vif.port_running[1] = 1;
  set_timing(1, 1280, 1650, 1390, 1430, 720, 750, 725, 730, 0, 730, 3333, 0);
  wr(A_GO, 2);
  settle_and_check("wb_rules: output 1 enabled at 720p", all_owners);
  set_1080p(1);
  set_wb(1, 0, 1920, 1080, 7680);
  wr(A_GO, 2);
  rule_case("blender 1 with output 1 pending", -1, 2);
  vif.wb_busy = 0;
  vif.port_running[1] = 0;
endtask

// One derived-value case on output 0
task derived_case(string name, int l, int fmt, int crop_x, int crop_y, int crop_w,
                            int crop_h, int win_x, int win_y, int win_w, int win_h, bit scale,
                            int hstep, int vstep, int hphase, int vphase);
  bit all_owners[3] = '{1, 1, 1};
  verdict_t v;
  set_layer(l, 0, l, fmt, crop_x, crop_y, crop_w, crop_h, win_x, win_y, win_w, win_h, 15360,
            8 * l, 8, scale, hstep, vstep, hphase, vphase);
  wr(A_GO, 1);
  v = ref_check();
  $display("derived: %-40s vis %0d (%0d,%0d)-(%0d,%0d) src %0d,%0d %0dx%0d phase %0d,%0d", name,
           v.derived[l].vis, v.derived[l].vis_x0, v.derived[l].vis_y0, v.derived[l].vis_x1,
           v.derived[l].vis_y1, v.derived[l].src_x, v.derived[l].src_y, v.derived[l].src_w,
           v.derived[l].src_h, v.derived[l].src_hphase, v.derived[l].src_vphase);
  expect_eq({name, ": reference verdict good"}, v.cause[0], 0);
  settle_and_check({"derived: ", name}, all_owners);
endtask

// Derived values of layers on and off screen
task test_derived();
  set_1080p(0);
  wr(A_IRQ_ENABLE, 0);
  derived_case("inside", 0, 0, 0, 0, 400, 300, 100, 100, 400, 300, 0, 0, 0, 0, 0);
  derived_case("partly off the left", 0, 0, 10, 20, 400, 300, -100, 50, 400, 300, 0, 0, 0, 0, 0);
  derived_case("partly off the right", 0, 0, 10, 20, 400, 300, 1800, 50, 400, 300, 0, 0, 0, 0, 0);
  derived_case("partly off the top", 0, 0, 10, 20, 400, 300, 50, -100, 400, 300, 0, 0, 0, 0, 0);
  derived_case("partly off the bottom", 0, 0, 10, 20, 400, 300, 50, 1000, 400, 300, 0, 0, 0, 0, 0);
  derived_case("off the top left corner", 0, 0, 0, 0, 400, 300, -100, -100, 400, 300, 0, 0, 0, 0, 0);
  derived_case("off the bottom right corner", 0, 0, 0, 0, 400, 300, 1800, 1000, 400, 300, 0, 0, 0, 0, 0);
  derived_case("one column left", 0, 0, 0, 0, 400, 300, -399, 10, 400, 300, 0, 0, 0, 0, 0);
  derived_case("one row at the bottom", 0, 0, 0, 0, 400, 300, 10, 1079, 400, 300, 0, 0, 0, 0, 0);
  derived_case("wholly off the left", 0, 0, 0, 0, 400, 300, -400, 10, 400, 300, 0, 0, 0, 0, 0);
  derived_case("wholly off the right", 0, 0, 0, 0, 400, 300, 1920, 10, 400, 300, 0, 0, 0, 0, 0);
  derived_case("wholly off the top", 0, 0, 0, 0, 400, 300, 10, -300, 400, 300, 0, 0, 0, 0, 0);
  derived_case("wholly off the bottom", 0, 0, 0, 0, 400, 300, 10, 1080, 400, 300, 0, 0, 0, 0, 0);
  derived_case("larger than the screen", 0, 0, 0, 0, 3000, 1500, -500, -200, 3000, 1500, 0, 0, 0, 0, 0);
  derived_case("scaled 2x ending at the screen edge", 2, 0, 0, 0, 960, 540, 0, 0, 1920, 1080, 1, 'h8000, 'h8000, 0, 0);
  derived_case("scaled 2x ending at the right edge", 2, 0, 0, 0, 400, 300, 1120, 480, 800, 600, 1, 'h8000, 'h8000, 0, 0);
  derived_case("scaled 2x past the bottom right", 2, 0, 0, 0, 400, 300, 1500, 900, 800, 600, 1, 'h8000, 'h8000, 0, 0);
  derived_case("scaled 2x off the top left", 2, 0, 100, 50, 400, 300, -150, -77, 800, 600, 1, 'h8000, 'h8000, 'h4000, -'h2000);
  derived_case("scaled 1/2 off the left", 2, 0, 0, 0, 1600, 1200, -300, 10, 800, 600, 1, 'h20000, 'h20000, 0, 0);
  derived_case("scaled 1/4 ending at the screen edge", 2, 5, 0, 0, 3840, 2160, 960, 540, 960, 540, 1, 'h40000, 'h40000, 'h8000, 'h8000);
  derived_case("scaled 3/4 with negative phases", 2, 12, 2, 2, 1000, 700, -33, -21, 1333, 933, 1, 'hC000, 'hC000, -'h18000, -'h6000);
  derived_case("scaled 16x, first taps clamp", 2, 0, 0, 0, 100, 60, -700, -500, 1600, 960, 1, 'h1000, 'h1000, 0, 0);
  derived_case("scaled, wholly off the right", 2, 0, 0, 0, 400, 300, 1920, 0, 800, 600, 1, 'h8000, 'h8000, 0, 0);
  derived_case("scaled, phase past the crop", 2, 0, 0, 0, 100, 100, 0, 0, 200, 200, 1, 'h8000, 'h8000, 'h700000, 0);

  $display("derived: random windows, steps and phases");
  for (int n = 0; n < 300; n++) begin
    int cw, ch, ww, wh, wx, wy, hs, vs, hp, vp;
    cw = $urandom_range(1, 3840);
    ch = $urandom_range(1, 2160);
    hs = $urandom_range('h1000, 'h40000);
    vs = $urandom_range('h1000, 'h40000);
    ww = $urandom_range(1, 4000);
    wh = $urandom_range(1, 2500);
    wx = $urandom_range(0, 4000) - 2000;
    wy = $urandom_range(0, 2400) - 1200;
    hp = $urandom_range(0, 'h80000) - 'h40000;
    vp = $urandom_range(0, 'h80000) - 'h40000;
    set_layer(2, 0, 2, 0, $urandom_range(0, 100), $urandom_range(0, 100), cw, ch, wx, wy, ww, wh,
              15360, 16, 8, 1, hs, vs, hp, vp);
    wr(a_layer(2, L_BUDGET), $urandom_range(0, 1) ? 32'hF_FFFF : $urandom_range(1000, 20000));
    wr(A_GO, 1);
    settle_and_check($sformatf("derived: random %0d", n));
  end
  $display("derived: %0d programs committed, %0d rejected", good_count, bad_count);
  expect_true("random windows mostly commit", good_count >= 150);
endtask

// Random programs for all owners at once
task random_layer(int l);
  int owner, fmt, cw, ch, ww, wh, base, size;
  bit scale;
  owner = $urandom_range(0, 3);
  fmt = (l < 2) ? $urandom_range(0, 9) : $urandom_range(10, 14);
  if ($urandom_range(0, 15) == 0) fmt = $urandom_range(0, 31);
  cw = $urandom_range(1, 2000);
  ch = $urandom_range(1, 1200);
  scale = (l >= 2) && $urandom_range(0, 1);
  ww = scale ? $urandom_range(1, 2500) : cw;
  wh = scale ? $urandom_range(1, 1500) : ch;
  base = $urandom_range(0, 44);
  size = $urandom_range(1, 8);
  set_layer(l, owner, $urandom_range(0, 3), fmt, $urandom_range(0, 64), $urandom_range(0, 64), cw,
            ch, $urandom_range(0, 2400) - 400, $urandom_range(0, 1400) - 200, ww, wh,
            ($urandom_range(0, 8) == 0) ? 32 * $urandom_range(0, 300) : 16384, base, size, scale,
            $urandom_range('hF00, 'h40100), $urandom_range('hF00, 'h40100),
            $urandom_range(0, 'h40000) - 'h20000, $urandom_range(0, 'h40000) - 'h20000);
  if ($urandom_range(0, 3) == 0) wr(a_layer(l, L_BUDGET), $urandom_range(0, 40000));
  if ($urandom_range(0, 7) == 0) wr(a_layer(l, L_THRESH0), $urandom);
endtask

task test_random();
  for (int round = 0; round < 200; round++) begin
    for (int k = 0; k < 2; k++) begin
      case ($urandom_range(0, 3))
        0: set_1080p(k);
        1: set_timing(k, 1280, 1650, 1390, 1430, 720, 750, 725, 730, 0, 730, 3333, 0);
        2: set_timing(k, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1110, 3333, 1);
        default: ;
      endcase
      if ($urandom_range(0, 5) == 0) wr(a_out(k, 7), $urandom_range(500, 1500));
    end
    for (int l = 0; l < 4; l++) if ($urandom_range(0, 2) != 0) random_layer(l);
    set_wb($urandom_range(0, 6), $urandom_range(0, 14), $urandom_range(0, 1) ? 1920 : 640,
           $urandom_range(0, 1) ? 1080 : 480, $urandom_range(0, 1) ? 7680 : 2560);
    wr(A_GO, $urandom_range(1, 7));
    settle_and_check($sformatf("random: round %0d", round));
  end
  $display("random: %0d programs committed, %0d rejected", good_count, bad_count);
  expect_true("random programs both commit and reject", good_count >= 50 && bad_count >= 50);
endtask

// Verdict latency
task test_latency();
  int e;
  logic [31:0] status;
  set_1080p(0);
  set_1080p(1);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 3);
  settle_and_check("latency: outputs enabled");
  vif.port_running = 2'b11;
  clear_monitors();

  $display("latency: commit-line events 255 and 256 cycles after GO");
  wr(A_GO, 1);
  e = last_done;
  to_cycle(e + 255);
  vif.commit_evt[0] = 1;
  @(negedge vif.clk);
  vif.commit_evt[0] = 0;
  wait_cycles(3);
  expect_eq("no commit 255 cycles after GO", commit_cycle[0].size(), 0);
  rd_check(A_GO, 1, "GO still pending");
  e = vif.cyc;
  pulse_commit(0, e + 2);
  wait_cycles(3);
  expect_eq("commit at the next event", commit_cycle[0].size(), 1);

  $display("latency: events in consecutive cycles at 255 and 256");
  wr(a_out(0, 8), 32'h1234_5678);
  wr(A_GO, 1);
  e = last_done;
  clear_monitors();
  to_cycle(e + 255);
  vif.commit_evt[0] = 1;
  @(negedge vif.clk);
  @(negedge vif.clk);
  vif.commit_evt[0] = 0;
  wait_cycles(3);
  expect_eq("one commit", commit_cycle[0].size(), 1);
  if (commit_cycle[0].size() == 1) expect_eq("commit 256 cycles after GO", commit_cycle[0][0], e + 256);
  expect_eq("one settings send", port_send_cycle[0].size(), 1);
  if (port_send_cycle[0].size() == 1) expect_eq("settings sent the cycle after", port_send_cycle[0][0], e + 257);
  expect_eq("committed value", vif.out_cfg[0].bg_color, 30'h1234_5678);

  $display("latency: a shadow write restarts the count");
  wr(A_GO, 1);
  wait_cycles(100);
  wr(a_out(0, 8), 32'h0765_4321);
  e = last_done;
  clear_monitors();
  to_cycle(e + 255);
  vif.commit_evt[0] = 1;
  @(negedge vif.clk);
  @(negedge vif.clk);
  vif.commit_evt[0] = 0;
  wait_cycles(3);
  expect_eq("one commit after the write", commit_cycle[0].size(), 1);
  if (commit_cycle[0].size() == 1) expect_eq("commit 256 cycles after the write", commit_cycle[0][0], e + 256);
  expect_eq("committed value of the write", vif.out_cfg[0].bg_color, 30'h0765_4321);

  $display("latency: COMMIT_STATUS ready bit");
  wr(A_GO, 1);
  e = last_done;
  to_cycle(e + 255);
  rd(A_COMMIT_STATUS, status);
  expect_eq("not ready at 255", status[0], 0);
  to_cycle(e + 256 + 2);
  rd(A_COMMIT_STATUS, status);
  expect_eq("ready later", status[0], 1);
  wr(a_out(0, 9), 32'h80);
  wr(A_GO, 1);
  e = last_done;
  to_cycle(e + 256);
  rd(A_COMMIT_STATUS, status);
  expect_eq("ready at 256", status[0], 1);

  $display("latency: a commit of another owner restarts the count");
  wr(A_GO, 2);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();
  pulse_commit(0, vif.cyc + 2);
  e = commit_cycle[0].size() > 0 ? commit_cycle[0][0] : 0;
  expect_eq("output 0 commits", commit_cycle[0].size(), 1);
  to_cycle(e + 255);
  vif.commit_evt[1] = 1;
  @(negedge vif.clk);
  @(negedge vif.clk);
  vif.commit_evt[1] = 0;
  wait_cycles(2);
  expect_eq("output 1 commits once", commit_cycle[1].size(), 1);
  if (commit_cycle[1].size() == 1)
    expect_eq("output 1 commits 256 cycles after output 0's commit", commit_cycle[1][0], e + 256);
  vif.port_running = 0;
endtask

// Requests that meet a commit point
task test_commit_race();
  int gaps[8] = '{1, 2, 3, 5, 17, 255, 256, 300};
  int t;
  verdict_t v;
  logic [31:0] data;
  bit all_owners[3] = '{1, 1, 1};
  set_1080p(0);
  set_1080p(1);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 3);
  settle_and_check("commit_race: programs committed", all_owners);
  vif.port_running = 2'b11;

  $display("commit_race: shadow write in the commit cycle");
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();
  t = vif.cyc + 3;
  v = ref_check();
  model_commit(0, v);
  go_m[0] = 0;
  to_cycle(t - 1);
  fork
    pulse_commit(0, t);
  join_none
  wr(a_out(0, 8), 32'h2AAA_AAAA);
  expect_eq("write completes in the commit cycle", last_done, t);
  wait_cycles(2);
  expect_eq("commit in that cycle", commit_cycle[0].size() == 1 && commit_cycle[0][0] == t, 1);
  expect_eq("active keeps the old value", vif.out_cfg[0].bg_color, act.out_r[0][8]);
  rd_check(a_out(0, 8), 32'h2AAA_AAAA, "shadow holds the write");
  check_active("commit_race: write in the commit cycle");

  $display("commit_race: GO written in the commit cycle stays pending");
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();
  t = vif.cyc + 3;
  v = ref_check();
  model_commit(0, v);
  to_cycle(t - 1);
  fork
    pulse_commit(0, t);
  join_none
  wr(A_GO, 1);
  wait_cycles(2);
  expect_eq("commit in the GO cycle", commit_cycle[0].size(), 1);
  rd_check(A_GO, 1, "GO pending after the commit");
  pulse_commit(0, t + 100);
  wait_cycles(2);
  expect_eq("no commit before the checker is ready again", commit_cycle[0].size(), 1);
  pulse_commit(0, t + 256);
  wait_cycles(2);
  expect_eq("commit once ready again", commit_cycle[0].size(), 2);
  go_m[0] = 0;
  rd_check(A_GO, 0, "GO cleared");

  $display("commit_race: GO of another owner written in the commit cycle");
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();
  t = vif.cyc + 3;
  to_cycle(t - 1);
  fork
    pulse_commit(0, t);
  join_none
  wr(A_GO, 2);
  wait_cycles(2);
  expect_eq("output 0 commits", commit_cycle[0].size(), 1);
  rd_check(A_GO, 2, "GO of output 0 cleared, output 1 pending");
  pulse_commit(1, t + 256);
  wait_cycles(2);
  expect_eq("output 1 commits later", commit_cycle[1].size(), 1);
  go_m = '{0, 0, 0};

  $display("commit_race: GO written in the commit cycle of an idle owner");
  clear_monitors();
  t = vif.cyc + 3;
  to_cycle(t - 1);
  fork
    pulse_commit(0, t);
  join_none
  wr(A_GO, 1);
  wait_cycles(2);
  expect_eq("no commit in the GO cycle", commit_cycle[0].size(), 0);
  rd_check(A_GO, 1, "GO pending");
  pulse_commit(0, t + 256);
  wait_cycles(2);
  expect_eq("commit at the next ready event", commit_cycle[0].size(), 1);
  go_m[0] = 0;

  $display("commit_race: shadow writes a few cycles before the commit event");
  foreach (gaps[i]) begin
    int k;
    k = gaps[i];
    wr(A_GO, 1);
    wait_cycles(CHECK_LATENCY + 2);
    wr(a_out(0, 8), 32'(k));
    t = last_done + k;
    clear_monitors();
    pulse_commit(0, t);
    wait_cycles(2);
    expect_eq($sformatf("commit with a write %0d cycles before", k), commit_cycle[0].size(),
              (k >= 256) ? 1 : 0);
    if (k >= 256) begin
      expect_eq($sformatf("committed value of the write %0d cycles before", k), vif.out_cfg[0].bg_color,
                k);
    end else begin
      rd_check(A_GO, 1, "GO stays pending");
      pulse_commit(0, t + 256);
      wait_cycles(2);
      expect_eq("commit at the next event", commit_cycle[0].size(), 1);
      expect_eq("value committed later", vif.out_cfg[0].bg_color, k);
    end
  end

  $display("commit_race: a write after GO");
  wr(A_GO, 1);
  t = last_done;
  wait_cycles(100);
  wr(a_layer(0, L_WIN_POS), {16'd0, 16'd40});
  clear_monitors();
  pulse_commit(0, t + 256);
  wait_cycles(2);
  expect_eq("no commit at 256 cycles after GO", commit_cycle[0].size(), 0);
  pulse_commit(0, last_done + 256);
  wait_cycles(2);
  expect_eq("commit 256 cycles after the write", commit_cycle[0].size(), 1);
  expect_eq("window of the write", vif.layer_cfg[0].win_x, 40);
  expect_eq("derived window of the write", vif.layer_cfg[0].vis_x0, 40);

  $display("commit_race: commits of two owners in one cycle");
  wr(A_GO, 3);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();
  t = vif.cyc + 3;
  to_cycle(t);
  vif.commit_evt = 2'b11;
  @(negedge vif.clk);
  vif.commit_evt = 0;
  wait_cycles(2);
  expect_eq("both commit", commit_cycle[0].size() + commit_cycle[1].size(), 2);
  if (commit_cycle[0].size() == 1 && commit_cycle[1].size() == 1)
    expect_eq("in the same cycle", commit_cycle[0][0], commit_cycle[1][0]);
  vif.port_running = 0;
  go_m = '{0, 0, 0};
  rd(A_GO, data);
  expect_eq("GO idle", data, 0);
endtask

// Layers moving between owners
task test_ownership();
  verdict_t v;
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("ownership: output 0 committed");

  $display("ownership: write-back takes V0");
  set_layer(2, WB, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 16, 8);
  set_wb(4, 0, 640, 480, 2560);
  clear_monitors();
  wr(A_GO, 4);
  settle_and_check("ownership: write-back owns V0");
  expect_eq("V0 started by the owner change", layer_start_cycle[2].size(), 1);
  if (layer_start_cycle[2].size() == 1 && commit_cycle[2].size() == 1)
    expect_eq("V0 starts the cycle after the commit", layer_start_cycle[2][0], commit_cycle[2][0] + 1);

  $display("ownership: output 0 takes write-back's layer");
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);
  v = ref_check();
  wr(A_GO, 1);
  v = ref_check();
  expect_eq("reference rejects on ownership", v.cause[0][R_OWNER], 1);
  expect_eq("reference names V0", v.layers[0], 4);
  settle_and_check("ownership: taking write-back's layer is rejected");

  $display("ownership: write-back releases V0");
  set_wb(0, 0, 1920, 1080, 7680);
  clear_monitors();
  wr(A_GO, 4);
  settle_and_check("ownership: V0 released");
  expect_eq("V0 started by the release", layer_start_cycle[2].size(), 1);
  expect_eq("V0 owner none", vif.layer_cfg[2].owner, OWNER_NONE);

  $display("ownership: output 0 takes V0");
  wr(A_GO, 1);
  settle_and_check("ownership: output 0 owns V0");
  expect_eq("V0 owner 0", vif.layer_cfg[2].owner, OWNER_OUT0);

  $display("ownership: same ZORDER on one output");
  wr(a_layer(2, L_CTRL), 32'h00FF_0000);
  wr(A_GO, 1);
  v = ref_check();
  expect_eq("reference names G0 and V0", v.layers[0], 5);
  settle_and_check("ownership: ZORDER duplicate");
  wr(a_layer(2, L_CTRL), 32'h00FF_0004);

  $display("ownership: output 0 hands V0 to output 1");
  set_1080p(1);
  wr(a_layer(2, L_CTRL), 32'h00FF_0005);
  wr(A_GO, 2);
  v = ref_check();
  expect_eq("output 1 cannot take V0 yet", v.cause[1][R_OWNER], 1);
  settle_and_check("ownership: output 1 rejected");
  wr(A_GO, 1);
  settle_and_check("ownership: output 0 releases V0");
  wr(A_GO, 2);
  settle_and_check("ownership: output 1 takes V0");
  expect_eq("V0 owner 1", vif.layer_cfg[2].owner, OWNER_OUT1);
endtask

// A layer of output k starts the cycle after the commit, and again with the frame start of the
// commit-line event at which the commit took place
task expect_started_by_commit(int l, int k, string what);
  expect_eq({what, ": starts"}, layer_start_cycle[l].size(), 1 + frame_start_cycle[k].size());
  if (layer_start_cycle[l].size() > 0 && commit_cycle[k].size() == 1)
    expect_eq({what, ": the cycle after the commit"}, layer_start_cycle[l][0], commit_cycle[k][0] + 1);
endtask

// Buffer ranges against every set
task test_rings();
  verdict_t v;
  set_1080p(0);
  set_1080p(1);
  set_gfx_full(0, 0, 0, 0);
  set_gfx_full(1, 1, 0, 10);
  wr(a_layer(1, L_RING0), {18'h0, 6'd4, 2'h0, 6'd10});
  wr(A_GO, 3);
  settle_and_check("rings: G0 on output 0, G1 on output 1 at 10..13");

  $display("rings: output 0 takes a range active on output 1");
  set_layer(2, 0, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 12, 4);
  wr(A_GO, 1);
  v = ref_check();
  expect_eq("reference rejects on rings", v.cause[0][R_RINGS], 1);
  settle_and_check("rings: overlap with output 1's active set");

  $display("rings: both owners pending with overlapping ranges");
  set_layer(2, 0, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 20, 4);
  wr(a_layer(1, L_RING0), {18'h0, 6'd4, 2'h0, 6'd22});
  wr(A_GO, 3);
  v = ref_check();
  expect_eq("both rejected", v.cause[0][R_RINGS] && v.cause[1][R_RINGS], 1);
  settle_and_check("rings: overlapping pending sets");

  $display("rings: output 1 disables G1, then output 0 takes its range");
  wr(a_layer(1, L_CTRL), 32'h00FF_0003);
  clear_monitors();
  wr(A_GO, 2);
  settle_and_check("rings: G1 disabled");
  expect_eq("G1 started by the release", layer_start_cycle[1].size(), 1);
  if (layer_start_cycle[1].size() == 1 && commit_cycle[1].size() == 1)
    expect_eq("G1 starts the cycle after the commit", layer_start_cycle[1][0], commit_cycle[1][0] + 1);
  set_layer(2, 0, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 10, 4);
  wr(A_GO, 1);
  settle_and_check("rings: V0 takes G1's old range");
  expect_eq("V0 owned by output 0", vif.layer_cfg[2].owner, OWNER_OUT0);

  $display("rings: swap of ranges within one owner");
  wr(a_layer(0, L_RING0), {18'h0, 6'd4, 2'h0, 6'd10});
  wr(a_layer(0, L_THRESH0), 32'h0004_0804);
  wr(a_layer(2, L_RING0), {18'h0, 6'd8, 2'h0, 6'd0});
  clear_monitors();
  wr(A_GO, 1);
  settle_and_check("rings: swap accepted");
  expect_started_by_commit(0, 0, "G0 started by its ring change");
  expect_started_by_commit(2, 0, "V0 started by its ring change");

  $display("rings: the two rings of one NV12 layer");
  wr(a_layer(2, L_FORMAT), 12);
  wr(a_layer(2, L_PITCH), {16'd640, 16'd640});
  wr(a_layer(2, L_RING1), {18'h0, 6'd4, 2'h0, 6'd7});
  wr(a_layer(2, L_THRESH1), 32'h0004_0804);
  wr(A_GO, 1);
  v = ref_check();
  expect_eq("rings of one layer overlap", v.cause[0][R_RINGS], 1);
  settle_and_check("rings: NV12 rings overlap");
  wr(a_layer(2, L_RING1), {18'h0, 6'd2, 2'h0, 6'd8});
  clear_monitors();
  wr(A_GO, 1);
  settle_and_check("rings: NV12 rings adjacent");
  expect_started_by_commit(2, 0, "V0 started by its second ring");

  $display("rings: a write-back layer's range");
  set_layer(3, WB, 0, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 40, 8);
  set_wb(5, 0, 640, 480, 2560);
  wr(A_GO, 4);
  settle_and_check("rings: V1 on write-back at 40..47");
  wr(a_layer(0, L_RING0), {18'h0, 6'd4, 2'h0, 6'd44});
  wr(A_GO, 1);
  settle_and_check("rings: output 0 against write-back's active set");
endtask

// Field starts never commit
task test_interlaced();
  int t;
  bit all_owners[3] = '{1, 1, 1};
  set_timing(0, 1920, 2200, 2008, 2052, 540, 562, 542, 547, 563, 1110, 3333, 1);
  set_layer(0, 0, 0, 0, 0, 0, 1920, 540, 0, 0, 1920, 540, 7680, 0, 8);
  wr(A_GO, 1);
  settle_and_check("interlaced: program committed", all_owners);
  vif.port_running[0] = 1;
  wr(a_out(0, 8), 32'h0ABC_DEF0);
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 2);
  clear_monitors();

  $display("interlaced: the field-1 start never commits");
  t = vif.cyc + 3;
  to_cycle(t);
  vif.field_evt[0] = 1;
  @(negedge vif.clk);
  vif.field_evt[0] = 0;
  wait_cycles(4);
  expect_eq("no commit at the field-1 start", commit_cycle[0].size(), 0);
  rd_check(A_GO, 1, "GO pending after the field-1 start");
  expect_eq("one field start", frame_start_cycle[0].size(), 1);
  if (frame_start_cycle[0].size() == 1) begin
    expect_eq("field start parity", frame_start_field[0][0], 1);
  end
  expect_eq("G0 starts with the field", layer_start_cycle[0].size(), 1);
  if (layer_start_cycle[0].size() == 1) expect_eq("G0 field parity", layer_start_field[0][0], 1);
  expect_eq("layers of no owner do not start", layer_start_cycle[1].size() + layer_start_cycle[2].size(), 0);

  $display("interlaced: the commit-line event commits");
  clear_monitors();
  clear_copies();
  t = vif.cyc + 3;
  pulse_commit(0, t);
  wait_cycles(TABLE_COPY_MAX + 8);
  expect_eq("commit at the commit line", commit_cycle[0].size(), 1);
  expect_eq("committed", vif.out_cfg[0].bg_color, 30'h0ABC_DEF0);
  expect_eq("one frame start", frame_start_cycle[0].size(), 1);
  if (frame_start_cycle[0].size() == 1) begin
    expect_eq("frame start parity", frame_start_field[0][0], 0);
    expect_true("frame start after the gamma copy", frame_start_cycle[0][0] > copy_last[5]);
  end
  expect_eq("G0 starts with the frame", layer_start_cycle[0].size(), 1);

  $display("interlaced: events without GO start frames at once");
  clear_monitors();
  t = vif.cyc + 3;
  pulse_commit(0, t);
  wait_cycles(4);
  expect_eq("frame start", frame_start_cycle[0].size(), 1);
  if (frame_start_cycle[0].size() == 1) expect_eq("two cycles after the event", frame_start_cycle[0][0], t + 2);
  vif.port_running[0] = 0;
endtask

// Staging tables and their copies
logic [23:0] clut_stage[2][256];
logic [9:0] scoef_stage[3][64][10];
logic [11:0] gamma_stage[2][3][1024];

task fill_tables();
  for (int g = 0; g < 2; g++) begin
    for (int i = 0; i < 256; i++) begin
      clut_stage[g][i] = 24'($urandom);
      wr(a_clut(g, i), 32'(clut_stage[g][i]));
    end
  end
  for (int s = 0; s < 3; s++) begin
    for (int p = 0; p < 64; p++) begin
      for (int t = 0; t < 10; t++) begin
        scoef_stage[s][p][t] = 10'($urandom);
        wr(a_scoef(s, p, (t < 6) ? t : t + 2), 32'(scoef_stage[s][p][t]));
      end
    end
  end
  for (int k = 0; k < 2; k++) begin
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 1024; i++) begin
        gamma_stage[k][c][i] = 12'($urandom);
        wr(a_gamma(k, c, i), 32'(gamma_stage[k][c][i]));
      end
    end
  end
endtask

task check_copy(int t, int commit_at, string what);
  int entries;
  entries = (t < 2) ? 256 : (t < 5 ? 64 : 1024);
  expect_eq({what, ": entries copied"}, copy_count[t], entries);
  // A scaler phase is written once its ten words have been read
  expect_eq({what, ": first write"}, copy_first[t],
            commit_at + ((t >= 2 && t < 5) ? 11 : 1));
  expect_true({what, ": copy within TABLE_COPY_MAX"}, copy_last[t] <= commit_at + TABLE_COPY_MAX);
  for (int i = 0; i < entries; i++) begin
    logic [127:0] want;
    if (t < 2) want = 128'(clut_stage[t][i]);
    else if (t < 5) begin
      want = '0;
      for (int n = 0; n < 6; n++) want[10*n+:10] = scoef_stage[t-2][i][n];
      for (int n = 0; n < 4; n++) want[60+10*n+:10] = scoef_stage[t-2][i][6+n];
      want[100] = copy_data[t][i][100];
    end else want = 128'({gamma_stage[t-5][0][i], gamma_stage[t-5][1][i], gamma_stage[t-5][2][i]});
    if (copy_data[t][i] != want) begin
      expect_eq($sformatf("%s: entry %0d", what, i), 64'(copy_data[t][i]), 64'(want));
      break;
    end
  end
endtask

task test_tables();
  int c;
  int held_done;
  logic [31:0] data;
  logic [31:0] status;
  bit all_owners[3] = '{1, 1, 1};

  $display("tables: filling every staging table");
  fill_tables();
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  set_layer(2, 0, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 16, 8);
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  wr(A_IRQ_ENABLE, 32'h1);
  clear_copies();
  clear_monitors();

  $display("tables: commit of output 0 copies gamma 0, CLUT 0 and V0 in parallel");
  wr(A_GO, 1);
  c = last_done + CHECK_LATENCY;
  to_cycle(c + 5);
  rd(A_COMMIT_STATUS, status);
  expect_eq("copy running for output 0", status[8], 1);
  to_cycle(c + 20);
  wr(a_clut(0, 7), 32'h00AB_CDEF);
  held_done = last_done;
  expect_true("CLUT 0 write held until its copy ends", held_done > copy_last[0]);
  expect_true("CLUT 0 write completes once its copy ends", held_done <= c + 256 + 2);
  rd(a_gamma(0, 0, 1000), data);
  expect_true("gamma read held until its copy ends", last_done > c + 1024);
  expect_eq("gamma read returns staging data", data, gamma_stage[0][0][1000]);
  wr(a_gamma(0, 2, 1023), 32'h0000_0FED);
  expect_eq("gamma write after its copy takes no wait state", last_waits, 0);
  wait_cycles(20);
  expect_eq("commit cycle", commit_cycle[0].size() == 1 && commit_cycle[0][0] == c, 1);
  check_copy(0, c, "CLUT 0");
  check_copy(2, c, "V0 scaler");
  check_copy(5, c, "gamma 0");
  expect_eq("CLUT 1 untouched", copy_count[1], 0);
  expect_eq("V1 untouched", copy_count[3], 0);
  expect_eq("gamma 1 untouched", copy_count[6], 0);
  rd(A_COMMIT_STATUS, status);
  expect_eq("copy over", status[8], 0);
  expect_true("COMMIT raised", vif.irq);

  $display("tables: COMMIT rises only after the last copy");
  clut_stage[0][7] = 24'hAB_CDEF;
  gamma_stage[0][2][1023] = 12'hFED;
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  clear_copies();
  clear_monitors();
  wr(A_GO, 1);
  c = last_done + CHECK_LATENCY;
  pulse_commit(0, c);
  while (!vif.irq) @(negedge vif.clk);
  expect_eq("COMMIT two cycles after the last gamma write", vif.cyc + 1, copy_last[5] + 2);
  expect_eq("staging writes held in the last copy now copied", copy_data[0][7], 128'hAB_CDEF);
  check_copy(5, c, "gamma 0 again");

  $display("tables: a table access of another table is not held");
  wr(A_IRQ_STATUS, 32'h3FF_FFFF);
  wr(a_out(0, 8), 32'h1);
  wr(A_GO, 1);
  c = last_done + CHECK_LATENCY;
  pulse_commit(0, c);
  to_cycle(c + 10);
  rd_check(a_clut(1, 9), 32'(clut_stage[1][9]), "CLUT 1 during gamma 0 copy");
  expect_eq("one wait state", last_waits, 1);
  wr(a_clut(1, 9), 32'h55);
  expect_eq("no wait state", last_waits, 0);
  clut_stage[1][9] = 24'h55;
  wait_cycles(TABLE_COPY_MAX);

  $display("tables: write-back commits fill its two coefficient copies in turn");
  set_wb(0, 0, 1920, 1080, 7680);
  for (int n = 0; n < 3; n++) begin
    clear_copies();
    wr(A_GO, 4);
    c = last_done + CHECK_LATENCY;
    wait_cycles(CHECK_LATENCY + 700);
    check_copy(4, c, "write-back scaler");
    expect_eq("write-back copy bank", copy_data[4][0][100], n % 2);
  end

  $display("tables: frame start after the copies of a commit at the commit line");
  vif.port_running[0] = 1;
  wr(a_out(0, 8), 32'h2);
  wr(A_GO, 1);
  wait_cycles(CHECK_LATENCY + 2);
  clear_copies();
  clear_monitors();
  c = vif.cyc + 3;
  pulse_commit(0, c);
  wait_cycles(TABLE_COPY_MAX + 8);
  expect_eq("settings sent the cycle after the commit", port_send_cycle[0].size() == 1 && port_send_cycle[0][0] == c + 1, 1);
  expect_eq("one frame start", frame_start_cycle[0].size(), 1);
  if (frame_start_cycle[0].size() == 1) begin
    expect_true("frame start after every copy", frame_start_cycle[0][0] > copy_last[5] &&
                frame_start_cycle[0][0] > copy_last[0] && frame_start_cycle[0][0] > copy_last[2]);
    expect_eq("layers start with the frame", layer_start_cycle[0].size() == 1 &&
              layer_start_cycle[0][0] == frame_start_cycle[0][0], 1);
  end
  vif.port_running[0] = 0;
endtask

// Core reset in mid-access and accesses right after it
task test_reset();
  logic [31:0] data;
  bit all_owners[3] = '{1, 1, 1};
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("reset: program committed", all_owners);
  wr(a_clut(0, 3), 32'h0012_3456);

  $display("reset: reset during a table read's wait state");
  @(negedge vif.clk);
  vif.psel = 1;
  vif.penable = 0;
  vif.pwrite = 0;
  vif.paddr = a_clut(0, 3);
  @(negedge vif.clk);
  vif.penable = 1;
  vif.rst_n = 0;
  #1;
  expect_eq("PREADY low in reset", vif.pready, 0);
  @(negedge vif.clk);
  #1;
  expect_eq("PREADY low in reset", vif.pready, 0);
  @(negedge vif.clk);
  vif.rst_n = 1;
  reset_banks(sh);
  reset_banks(act);
  for (int l = 0; l < 4; l++) act_derived[l] = derived_zero();
  go_m = '{0, 0, 0};
  #1;
  expect_eq("access without a setup phase waits", vif.pready, 0);
  begin
    int waits;
    waits = 0;
    while (!vif.pready) begin
      @(negedge vif.clk);
      #1;
      waits++;
    end
    expect_eq("held access completes", vif.prdata, 32'h0012_3456);
    expect_eq("no error", vif.pslverr, 0);
    expect_eq("waits after reset", waits, 2);
  end
  @(negedge vif.clk);
  vif.psel = 0;
  vif.penable = 0;
  check_active("reset: banks disabled");
  check_owners("reset");
  rd_check(A_GO, 0, "GO after reset");
  rd_check(a_out(0, 1), 0, "shadow reset");

  $display("reset: reset during a register write");
  @(negedge vif.clk);
  vif.psel = 1;
  vif.penable = 0;
  vif.pwrite = 1;
  vif.paddr = a_out(1, 8);
  vif.pwdata = 32'h1234_5678;
  vif.pstrb = 4'hF;
  @(negedge vif.clk);
  vif.penable = 1;
  vif.rst_n = 0;
  @(negedge vif.clk);
  vif.psel = 0;
  vif.penable = 0;
  vif.rst_n = 1;

  $display("reset: access in the first cycle after reset");
  vif.psel = 1;
  vif.penable = 0;
  vif.pwrite = 0;
  vif.paddr = a_out(1, 9);
  @(negedge vif.clk);
  vif.penable = 1;
  #1;
  expect_eq("first access after reset ready at once", vif.pready, 1);
  expect_eq("BG_ALPHA reset value", vif.prdata, 32'hFF);
  @(negedge vif.clk);
  vif.psel = 0;
  vif.penable = 0;
  rd_check(a_out(1, 8), 0, "write cut by reset has no effect");
  wr(a_out(1, 8), 32'h0000_0077);
  rd_check(a_out(1, 8), 32'h77, "write after reset");

  $display("reset: reset during a table copy");
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  clear_copies();
  wait_cycles(CHECK_LATENCY + 100);
  expect_true("copy under way", copy_count[5] > 0 && copy_count[5] < 1024);
  core_reset(1);
  clear_copies();
  wr(a_gamma(0, 0, 5), 32'h123);
  expect_eq("table write right after reset is not held", last_waits, 0);
  wait_cycles(50);
  expect_eq("copy stopped by reset", copy_count[5], 0);
  check_active("reset: banks disabled after reset in a copy");

  $display("reset: GO pending over a reset");
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  vif.port_running[0] = 1;
  wr(A_GO, 1);
  core_reset(1);
  vif.port_running[0] = 0;
  wait_cycles(CHECK_LATENCY + 8);
  rd_check(A_GO, 0, "GO cleared by reset");
  check_active("reset: nothing committed");
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("reset: commit after reset", all_owners);
endtask

// Write-back's commit waits while write-back is busy
task test_wb_commit_wait();
  bit all_owners[3] = '{1, 1, 1};
  logic [31:0] data;
  int busy_end;
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("wb_commit_wait: output 0 committed", all_owners);
  vif.wb_busy = 1;
  set_wb(0, 0, 1920, 1080, 7680);
  commit_cycle[2].delete();
  wr(A_GO, 4);
  wait_cycles(CHECK_LATENCY + 200);
  rd(A_COMMIT_STATUS, data);
  expect_eq("write-back verdict ready and good while busy", {data[6], data[2]}, 2'b11);
  rd_check(A_GO, 4, "write-back GO held while busy");
  expect_eq("no write-back commit while busy", commit_cycle[2].size(), 0);
  vif.wb_busy = 0;
  busy_end = vif.cyc + 1;
  wait_cycles(8);
  expect_eq("one write-back commit once busy falls", commit_cycle[2].size(), 1);
  if (commit_cycle[2].size() == 1) begin
    expect_true("write-back commit after busy falls", commit_cycle[2][0] >= busy_end);
  end
  rd_check(A_GO, 0, "write-back GO cleared by its commit");
endtask

// GO across port starts, port resets and the ends of table copies, cycle by cycle. The
// reference gives every commit point from the active ENABLE and the pulsed events, and every
// copy, COMMIT and frame start from the copy rules.
longint window_events[2][$];
longint window_commits[3][$];

task wait_until(longint c);
  while (vif.cyc < c) @(negedge vif.clk);
endtask

// Start a case once every copy has ended
task window_begin();
  wait_cycles(TABLE_COPY_MAX + 8);
  clear_monitors();
  clear_copies();
  cp.runs.delete();
  for (int k = 0; k < 2; k++) window_events[k].delete();
  for (int k = 0; k < 3; k++) window_commits[k].delete();
endtask

// Apply a commit of owner k in cycle c to the reference, before any later write
task window_commit(int k, longint c, string what);
  verdict_t v;
  int owners[4];
  bit started[TABLES];
  v = ref_check();
  expect_eq({what, ": reference verdict good"}, v.cause[k], 0);
  for (int l = 0; l < 4; l++) owners[l] = sh.layer_r[l][0] & 3;
  model_commit(k, v);
  go_m[k] = 0;
  copies_commit(cp, k, c, owners, started);
  last_restart = c;
  window_commits[k].push_back(c);
endtask

function void sorted_unique(ref longint q[$]);
  longint out[$];
  q.sort();
  foreach (q[i]) if (out.size() == 0 || out[out.size()-1] != q[i]) out.push_back(q[i]);
  q = out;
endfunction

task expect_cycles(string what, int got[$], longint want[$]);
  expect_eq({what, ": count"}, got.size(), want.size());
  foreach (want[i]) begin
    if (i < got.size()) expect_eq($sformatf("%s: cycle %0d", what, i), got[i], want[i]);
  end
endtask

// Compare commits, settings sends, COMMIT, frame starts, copies and banks with the reference
task window_check(string what);
  for (int k = 0; k < 3; k++) begin
    longint raised[$];
    expect_cycles($sformatf("%s: commits of owner %0d", what, k), commit_cycle[k], window_commits[k]);
    expect_eq($sformatf("%s: rejects of owner %0d", what, k), reject_cycle[k].size(), 0);
    foreach (window_commits[k][i]) raised.push_back(copies_idle(cp, k, window_commits[k][i]) + 1);
    sorted_unique(raised);
    expect_cycles($sformatf("%s: COMMIT of owner %0d", what, k), commit_raised_cycle[k], raised);
  end
  for (int k = 0; k < 2; k++) begin
    longint sent[$];
    longint starts[$];
    foreach (window_commits[k][i]) sent.push_back(window_commits[k][i] + 1);
    expect_cycles($sformatf("%s: settings of output %0d", what, k), port_send_cycle[k], sent);
    foreach (window_events[k][i]) starts.push_back(copies_idle(cp, k, window_events[k][i]) + 1);
    sorted_unique(starts);
    expect_cycles($sformatf("%s: frame starts of output %0d", what, k), frame_start_cycle[k], starts);
  end
  for (int t = 0; t < TABLES; t++) begin
    longint last;
    last = copy_end_cycle(cp, t);
    expect_eq($sformatf("%s: table %0d copied", what, t), copy_count[t] > 0, last >= 0);
    if (copy_count[t] > 0 && last >= 0)
      expect_eq($sformatf("%s: table %0d last copy write", what, t), copy_last[t], last);
    if (t < T_SCOEF0 || t >= T_GAMMA0)
      expect_eq($sformatf("%s: table %0d copy writes", what, t), copy_count[t], copy_cycles(cp, t));
  end
  rd_check(A_GO, {29'h0, go_m[2], go_m[1], go_m[0]}, {what, ": GO"});
  check_active(what);
  begin
    string line;
    line = what;
    for (int k = 0; k < 3; k++) begin
      foreach (window_commits[k][i])
        line = {line, $sformatf(", owner %0d commits at +%0d", k, window_commits[k][i] - window_commits[k][0])};
    end
    for (int t = 0; t < TABLES; t++) begin
      if (copy_count[t] > 0)
        line = {line, $sformatf(", table %0d copied in %0d cycles", t, copy_cycles(cp, t))};
    end
    for (int k = 0; k < 2; k++) line = {line, $sformatf(", %0d frame starts", frame_start_cycle[k].size())};
    $display("%s", line);
  end
endtask

// Write GO for owner k and pulse a commit-line event in the cycle its verdict turns ready
task window_go(int k, string what);
  longint ready, c;
  longint events[$];
  bit enable;
  wr(A_GO, 32'(1) << k);
  ready = verdict_ready_cycle();
  enable = (k < 2) && act.out_r[k][0][0];
  if (enable) events.push_back(ready);
  c = first_commit_point(k, enable, ready, events);
  window_commit(k, c, what);
  if (enable) begin
    window_events[k].push_back(ready);
    pulse_commit(k, int'(ready));
  end
  wait_until(c + 2);
endtask

// Bring output k's active ENABLE to the value given
task window_output_enable(int k, bit enable);
  if (act.out_r[k][0][0] == enable) return;
  window_begin();
  wr(a_out(k, 0), 32'(enable));
  window_go(k, $sformatf("output %0d ENABLE %0d", k, enable));
  vif.port_running[k] = enable;
  wait_until(vif.cyc + TABLE_COPY_MAX + 8);
  window_check($sformatf("go_windows: output %0d ENABLE %0d", k, enable));
endtask

// GO ready at every cycle from the enabling commit, which sends the settings, to past the first
// commit-line event; the core sees the running port one cycle after that event
task window_port_start();
  $display("go_windows: GO across a port start");
  for (int j = 0; j <= 12; j++) begin
    longint c1, r, e, e2, c2;
    string what;
    window_output_enable(0, 0);
    window_begin();
    wr(a_gamma(0, 0, j), 32'(j));
    wr(a_out(0, 0), 32'h1);
    wr(A_GO, 1);
    c1 = first_commit_point(0, act.out_r[0][0][0], verdict_ready_cycle(), window_events[0]);
    window_commit(0, c1, "enabling commit");
    to_cycle(int'(c1) + j - 1);
    wr(a_out(0, 8), 32'h100 + 32'(j));
    expect_eq("shadow write cycle", last_done, c1 + j);
    wr(A_GO, 1);
    r = verdict_ready_cycle();
    e = c1 + 264;
    e2 = e + 1100;
    what = $sformatf("go_windows: port start, GO %0d cycles after the commit, ready %0d cycles from the first commit line", j, r - e);
    window_events[0] = '{e, e2};
    c2 = first_commit_point(0, act.out_r[0][0][0], r, window_events[0]);
    fork
      pulse_commit(0, int'(e));
      begin
        to_cycle(int'(e) + 1);
        vif.port_running[0] = 1;
      end
    join
    pulse_commit(0, int'(e2));
    window_commit(0, c2, what);
    wait_until(e2 + TABLE_COPY_MAX + 8);
    window_check(what);
    expect_eq({what, ": committed value"}, vif.out_cfg[0].bg_color, 32'h100 + 32'(j));
  end
endtask

// GO ready at every cycle across the start of a port reset, its release and the first commit
// line after the restart; the core sees the port stop and run again at those cycles
task window_port_reset();
  string edge_name[3] = '{"reset", "release", "first commit line"};
  $display("go_windows: GO across a port reset");
  window_output_enable(0, 1);
  vif.port_running[0] = 1;
  for (int mode = 0; mode < 3; mode++) begin
    for (int d = -3; d <= 3; d++) begin
      longint r, p, q, e, e2, c;
      string what;
      window_begin();
      wr(a_out(0, 8), 32'h200 + 32'(16 * mode + d + 3));
      wr(A_GO, 1);
      r = verdict_ready_cycle();
      case (mode)
        0: begin
          p = r - d;
          q = p + 60;
          e = q + 40;
        end
        1: begin
          q = r - d;
          p = q - 60;
          e = q + 40;
        end
        default: begin
          e = r - d;
          q = e - 40;
          p = q - 60;
        end
      endcase
      e2 = e + 1100;
      what = $sformatf("go_windows: port %s %0d cycles after GO is ready", edge_name[mode], d);
      window_events[0] = '{e, e2};
      c = first_commit_point(0, act.out_r[0][0][0], r, window_events[0]);
      fork
        begin
          to_cycle(int'(p));
          vif.port_running[0] = 0;
          to_cycle(int'(q));
          vif.port_running[0] = 1;
        end
        begin
          pulse_commit(0, int'(e));
          pulse_commit(0, int'(e2));
        end
      join
      window_commit(0, c, what);
      wait_until(e2 + TABLE_COPY_MAX + 8);
      window_check(what);
    end
  end
endtask

// An idle output's GO ready at every cycle across the ends of the CLUT and gamma copies of its
// last commit
task window_idle_copy_end();
  int gaps[11] = '{256, 257, 258, 259, 1021, 1022, 1023, 1024, 1025, 1026, 1027};
  $display("go_windows: idle output's GO across the end of its copies");
  window_output_enable(0, 0);
  foreach (gaps[i]) begin
    longint c1, r, c2;
    string what;
    window_begin();
    wr(a_clut(0, gaps[i] % 256), 32'(gaps[i]));
    wr(a_gamma(0, 1, gaps[i] % 1024), 32'(gaps[i]));
    wr(a_out(0, 8), 32'h300 + 32'(i));
    wr(A_GO, 1);
    c1 = first_commit_point(0, act.out_r[0][0][0], verdict_ready_cycle(), window_events[0]);
    window_commit(0, c1, "first commit");
    to_cycle(int'(c1) + gaps[i] - CHECK_LATENCY - 1);
    wr(A_GO, 1);
    r = verdict_ready_cycle();
    what = $sformatf("go_windows: idle output 0, GO ready %0d cycles after its commit", r - c1);
    c2 = first_commit_point(0, act.out_r[0][0][0], r, window_events[0]);
    window_commit(0, c2, what);
    wait_until(c2 + TABLE_COPY_MAX + 8);
    window_check(what);
  end
endtask

// Write-back's GO ready at every cycle across the end of the V0 scaler copy of its last commit
task window_wb_copy_end();
  $display("go_windows: write-back's GO across the end of its copies");
  window_begin();
  set_layer(2, WB, 1, 0, 0, 0, 640, 480, 0, 0, 640, 480, 2560, 16, 8);
  set_wb(4, 0, 640, 480, 2560);
  for (int gap = 638; gap <= 644; gap++) begin
    longint c1, r, c2;
    string what;
    window_begin();
    wr(a_scoef(0, gap % 64, 1), 32'(gap));
    wr(A_GO, 4);
    c1 = first_commit_point(WB, 0, verdict_ready_cycle(), window_events[0]);
    window_commit(WB, c1, "first write-back commit");
    to_cycle(int'(c1) + gap - CHECK_LATENCY - 1);
    wr(A_GO, 4);
    r = verdict_ready_cycle();
    what = $sformatf("go_windows: write-back GO ready %0d cycles after its commit", r - c1);
    c2 = first_commit_point(WB, 0, r, window_events[0]);
    window_commit(WB, c2, what);
    wait_until(c2 + TABLE_COPY_MAX + 8);
    window_check(what);
  end
endtask

// An enabled output's commit-line event at every cycle across the end of the gamma copy of its
// last commit, and an idle output's commit while that copy runs
task window_output_copy_end();
  $display("go_windows: enabled output's commit line across the end of its copies");
  window_output_enable(0, 1);
  for (int gap = 1021; gap <= 1027; gap++) begin
    longint e1, e2, e3, c2;
    string what;
    window_begin();
    wr(a_gamma(0, 2, gap % 1024), 32'(gap));
    wr(a_out(0, 8), 32'h400 + 32'(gap));
    wr(A_GO, 1);
    e1 = verdict_ready_cycle() + 4;
    window_events[0].push_back(e1);
    window_commit(0, first_commit_point(0, 1, verdict_ready_cycle(), window_events[0]),
                  "first commit");
    pulse_commit(0, int'(e1));
    wr(a_out(0, 8), 32'h500 + 32'(gap));
    wr(A_GO, 1);
    e2 = e1 + gap;
    e3 = e2 + 1100;
    what = $sformatf("go_windows: output 0 commit line %0d cycles after its last commit", gap);
    window_events[0].push_back(e2);
    window_events[0].push_back(e3);
    c2 = first_commit_point(0, 1, verdict_ready_cycle(), '{e2, e3});
    window_commit(0, c2, what);
    pulse_commit(0, int'(e2));
    pulse_commit(0, int'(e3));
    wait_until(e3 + TABLE_COPY_MAX + 8);
    window_check(what);
  end

  $display("go_windows: an idle output commits while another output's copy runs");
  begin
    longint e1, r;
    window_begin();
    wr(a_gamma(0, 2, 7), 32'h7);
    wr(a_out(0, 8), 32'h600);
    wr(A_GO, 1);
    e1 = verdict_ready_cycle() + 4;
    window_events[0].push_back(e1);
    window_commit(0, first_commit_point(0, 1, verdict_ready_cycle(), window_events[0]),
                  "output 0 commit");
    pulse_commit(0, int'(e1));
    to_cycle(int'(e1) + 100);
    wr(a_out(1, 8), 32'h601);
    wr(A_GO, 2);
    r = verdict_ready_cycle();
    window_commit(1, first_commit_point(1, act.out_r[1][0][0], r, window_events[1]), "output 1 commit");
    wait_until(r + TABLE_COPY_MAX + 8);
    window_check("go_windows: output 1 commits during output 0's gamma copy");
  end
endtask

task test_go_windows();
  set_1080p(0);
  set_gfx_full(0, 0, 0, 0);
  wr(A_GO, 1);
  settle_and_check("go_windows: output 0 committed");
  window_port_start();
  window_port_reset();
  window_idle_copy_end();
  window_output_copy_end();
  window_wb_copy_end();
endtask
