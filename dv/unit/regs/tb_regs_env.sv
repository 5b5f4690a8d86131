// Test environment of the mdp_regs testbench

`timescale 1ns / 1ps

package tb_regs_env_pkg;

  import mdp_pkg::*;
  import tb_regs_ref::*;

  class tb_regs_env;

    virtual tb_regs_if vif;

    int errors = 0;
    int checks = 0;
    string test_name;

    task expect_eq(string what, longint got, longint want);
      checks++;
      if (got != want) begin
        errors++;
        $display("ERROR cycle %0d: %s: got 0x%0h, expected 0x%0h", vif.cyc, what, got, want);
      end
    endtask

    task expect_true(string what, bit cond);
      checks++;
      if (!cond) begin
        errors++;
        $display("ERROR cycle %0d: %s", vif.cyc, what);
      end
    endtask

    // Reference state
    int good_count = 0;
    int bad_count = 0;
    banks_t sh;
    banks_t act;
    derived_t act_derived[4];
    bit go_m[3];
    copies_t cp;

    // Last cycle that restarted the checker's count: a shadow or GO write, a commit or a rejection
    longint last_restart = 0;

    function longint verdict_ready_cycle();
      return last_restart + CHECK_LATENCY;
    endfunction

    // Shadow registers and GO, whose writes restart the checker
    function bit restarts_checker(logic [15:0] addr);
      int index;
      index = addr[6:2];
      if (addr == A_GO) return 1;
      if (addr[15:8] == 8'h01) return index < OUT_REGS;
      if (addr[15:9] == 7'h01) return index < ((addr[8:7] >= 2) ? LAYER_REGS : GFX_REGS);
      if (addr[15:7] == 9'h008) return index < WB_REGS - 1;
      return 0;
    endfunction

    function active_t active_view();
      active_t a;
      for (int l = 0; l < 4; l++) begin
        a.owner[l] = act.layer_r[l][0] & 3;
        a.fmt[l]   = act.layer_r[l][1] & 32'h1F;
        for (int p = 0; p < 2; p++) begin
          a.ring_base[l][p] = act.layer_r[l][12+p] & 32'h3F;
          a.ring_size[l][p] = (act.layer_r[l][12+p] >> 8) & 32'h3F;
        end
      end
      for (int k = 0; k < 2; k++) begin
        a.out_enable[k] = act.out_r[k][0][0];
        a.out_hact[k]   = act.out_r[k][1] & 32'hFFFF;
        a.out_vact[k]   = act.out_r[k][3] & 32'hFFFF;
      end
      return a;
    endfunction

    function verdict_t ref_check();
      active_t a;
      a = active_view();
      return check(sh, a, go_m);
    endfunction

    // Copy banks of owner k as a commit does
    function void model_commit(int k, verdict_t v);
      if (k < 2) act.out_r[k] = sh.out_r[k];
      else act.wb_r = sh.wb_r;
      for (int l = 0; l < 4; l++) begin
        int so, ao;
        so = sh.layer_r[l][0] & 3;
        ao = act.layer_r[l][0] & 3;
        if (so == k) begin
          act.layer_r[l] = sh.layer_r[l];
          act_derived[l] = v.derived[l];
        end else if (ao == k) begin
          act.layer_r[l][0] = (act.layer_r[l][0] & ~32'h3) | NONE;
        end
      end
    endfunction

    // Track the model's view of a write
    function void model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      int unsigned m;
      int index;
      m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      index = addr[6:2];
      if (addr[15:8] == 8'h01 && index < OUT_REGS) begin
        int k;
        k = addr[7];
        m &= out_mask(index);
        sh.out_r[k][index] = (sh.out_r[k][index] & ~m) | (data & m);
      end else if (addr[15:9] == 7'h01) begin
        int l;
        l = addr[8:7];
        if (index < ((l >= 2) ? LAYER_REGS : GFX_REGS)) begin
          m &= layer_mask(l, index);
          sh.layer_r[l][index] = (sh.layer_r[l][index] & ~m) | (data & m);
        end
      end else if (addr[15:7] == 9'h008 && index < WB_REGS) begin
        m &= wb_mask(index);
        sh.wb_r[index] = (sh.wb_r[index] & ~m) | (data & m);
      end else if (addr == A_GO && strb[0]) begin
        for (int k = 0; k < 3; k++) if (data[k]) go_m[k] = 1;
      end
    endfunction

    // Move to the falling edge inside cycle c, where inputs for cycle c are set
    task to_cycle(int c);
      if (vif.cyc > c - 1) expect_true($sformatf("cycle %0d already passed", c), 0);
      while (vif.cyc < c - 1) @(negedge vif.clk);
    endtask

    task wait_cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    // APB transfer, started and ended at a falling edge
    task apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
             input logic [3:0] strb, output logic [31:0] rdata, output bit err, output int waits,
             output int done);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = data;
      vif.pstrb = write ? strb : 4'h0;
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      #1;
      while (!vif.pready) begin
        @(negedge vif.clk);
        #1;
        waits++;
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      done  = vif.cyc + 1;
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
    endtask

    int last_done;
    int last_waits;

    task wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit want_err = 0);
      logic [31:0] rdata;
      bit err;
      apb(1, addr, data, strb, rdata, err, last_waits, last_done);
      expect_eq($sformatf("PSLVERR of write to 0x%04h", addr), err, want_err);
      if (!err) begin
        model_write(addr, data, strb);
        if (restarts_checker(addr)) last_restart = last_done;
        if (table_of_addr(addr) >= 0) cp.written[table_of_addr(addr)] = 1;
      end
    endtask

    task rd(logic [15:0] addr, output logic [31:0] data, input bit want_err = 0);
      bit err;
      apb(0, addr, 0, 0, data, err, last_waits, last_done);
      expect_eq($sformatf("PSLVERR of read of 0x%04h", addr), err, want_err);
    endtask

    task rd_check(logic [15:0] addr, logic [31:0] want, string what = "");
      logic [31:0] data;
      rd(addr, data);
      expect_eq($sformatf("read 0x%04h %s", addr, what), data, want);
    endtask

    // Reset the core, with the bus idle
    task core_reset(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_n = 0;
      vif.psel = 0;
      vif.penable = 0;
      wait_cycles(cycles);
      vif.rst_n = 1;
      reset_banks(sh);
      reset_banks(act);
      for (int l = 0; l < 4; l++) act_derived[l] = derived_zero();
      go_m = '{0, 0, 0};
      copies_reset(cp);
      last_restart = vif.cyc;
    endtask

    // Monitors of the pulse outputs
    int port_send_cycle[2][$];
    int frame_start_cycle[2][$];
    bit frame_start_field[2][$];
    int layer_start_cycle[4][$];
    bit layer_start_field[4][$];
    int wb_start_count = 0;
    int commit_cycle[3][$];
    int reject_cycle[3][$];
    int commit_raised_cycle[3][$];


    function void clear_monitors();
      for (int k = 0; k < 2; k++) begin
        port_send_cycle[k].delete();
        frame_start_cycle[k].delete();
        frame_start_field[k].delete();
      end
      for (int l = 0; l < 4; l++) begin
        layer_start_cycle[l].delete();
        layer_start_field[l].delete();
      end
      for (int k = 0; k < 3; k++) begin
        commit_cycle[k].delete();
        reject_cycle[k].delete();
        commit_raised_cycle[k].delete();
      end
      wb_start_count = 0;
    endfunction

    // Table copy monitor: cycle and data of every active write
    int copy_first[7], copy_last[7], copy_count[7];
    logic [127:0] copy_data[7][int];


    function void clear_copies();
      for (int t = 0; t < 7; t++) begin
        copy_count[t] = 0;
        copy_first[t] = 0;
        copy_last[t]  = 0;
        copy_data[t].delete();
      end
    endfunction


    // Record pulses and table writes, after the inputs of each cycle are driven
    task monitor();
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.rst_n) begin
          for (int k = 0; k < 2; k++) begin
            if (vif.port_cfg_send[k]) port_send_cycle[k].push_back(vif.cyc + 1);
            if (vif.frame_start[k]) begin
              frame_start_cycle[k].push_back(vif.cyc + 1);
              frame_start_field[k].push_back(vif.frame_field[k]);
            end
          end
          for (int l = 0; l < 4; l++) begin
            if (vif.layer_start[l]) begin
              layer_start_cycle[l].push_back(vif.cyc + 1);
              layer_start_field[l].push_back(vif.layer_field[l]);
            end
          end
          if (vif.wb_start) wb_start_count++;
          for (int k = 0; k < 3; k++) begin
            if (vif.commit[k]) commit_cycle[k].push_back(vif.cyc + 1);
            if (vif.reject[k]) reject_cycle[k].push_back(vif.cyc + 1);
            if (vif.commit_done[k]) commit_raised_cycle[k].push_back(vif.cyc + 2);
          end
          for (int g = 0; g < 2; g++) begin
            if (vif.clut_wr[g].we) begin
              if (copy_count[g] == 0) copy_first[g] = vif.cyc + 1;
              copy_last[g] = vif.cyc + 1;
              copy_count[g]++;
              copy_data[g][int'(vif.clut_wr[g].addr)] = vif.clut_wr[g].data;
            end
          end
          for (int s = 0; s < 3; s++) begin
            if (vif.scoef_wr[s].we) begin
              if (copy_count[2+s] == 0) copy_first[2+s] = vif.cyc + 1;
              copy_last[2+s] = vif.cyc + 1;
              copy_count[2+s]++;
              copy_data[2+s][int'(vif.scoef_wr[s].addr)] = {
                vif.scoef_wr[s].bank, vif.scoef_wr[s].vcoef, vif.scoef_wr[s].hcoef
              };
            end
          end
          for (int k = 0; k < 2; k++) begin
            if (vif.gamma_wr[k].we) begin
              if (copy_count[5+k] == 0) copy_first[5+k] = vif.cyc + 1;
              copy_last[5+k] = vif.cyc + 1;
              copy_count[5+k]++;
              copy_data[5+k][int'(vif.gamma_wr[k].addr)] = vif.gamma_wr[k].data;
            end
          end
        end
      end
    endtask

    // Pulse an event for one cycle, starting in cycle c
    task pulse_commit(int k, int c);
      to_cycle(c);
      vif.commit_evt[k] = 1;
      @(negedge vif.clk);
      vif.commit_evt[k] = 0;
    endtask

    // Programs
    task set_timing(int k, int hact, int htotal, int hss, int hse, int vact, int vt0, int vss,
                    int vse, int vt1, int cline, int budget, bit il, bit en = 1);
      wr(a_out(k, 0), {30'h0, il, en});
      wr(a_out(k, 1), {16'(htotal), 16'(hact)});
      wr(a_out(k, 2), {16'(hse), 16'(hss)});
      wr(a_out(k, 3), {16'(vt0), 16'(vact)});
      wr(a_out(k, 4), {16'(vse), 16'(vss)});
      wr(a_out(k, 5), 32'(vt1));
      wr(a_out(k, 6), 32'(cline));
      wr(a_out(k, 7), 32'(budget));
    endtask

    task set_1080p(int k);
      set_timing(k, 1920, 2200, 2008, 2052, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
    endtask

    task set_layer(int l, int owner, int zorder, int fmt, int crop_x, int crop_y, int crop_w,
                   int crop_h, int win_x, int win_y, int win_w, int win_h, int pitch0,
                   int ring_base, int ring_size, bit scale = 0, int hstep = 'h10000,
                   int vstep = 'h10000, int hphase = 0, int vphase = 0, int rotation = 0);
      wr(a_layer(l, L_CTRL), 32'h00FF_0000 | 32'(zorder << 2) | 32'(owner));
      wr(a_layer(l, L_FORMAT), 32'(fmt) | (scale ? 32'h400 : 0) | 32'(rotation << 12));
      wr(a_layer(l, L_BASE0), 32'h0010_0000 + 32'(l) * 32'h0100_0000);
      wr(a_layer(l, L_BASE1), 32'h0080_0000 + 32'(l) * 32'h0100_0000);
      wr(a_layer(l, L_PITCH), {16'(pitch0), 16'(pitch0)});
      wr(a_layer(l, L_CROP_POS), {16'(crop_y), 16'(crop_x)});
      wr(a_layer(l, L_CROP_SIZE), {16'(crop_h), 16'(crop_w)});
      wr(a_layer(l, L_WIN_POS), {16'(win_y), 16'(win_x)});
      wr(a_layer(l, L_WIN_SIZE), {16'(win_h), 16'(win_w)});
      wr(a_layer(l, L_RING0), {18'h0, 6'(ring_size), 2'h0, 6'(ring_base)});
      wr(a_layer(l, L_THRESH0), {8'h0, 8'(ring_size), 8'(2 * ring_size), 8'(ring_size)});
      wr(a_layer(l, L_BUDGET), 32'hF_FFFF);
      if (l >= 2) begin
        wr(a_layer(l, L_RING1), {18'h0, 6'(ring_size / 2), 2'h0, 6'(ring_base + ring_size)});
        wr(a_layer(l, L_THRESH1), {8'h0, 8'(ring_size / 2), 8'(ring_size), 8'(ring_size / 2)});
        wr(a_layer(l, L_HSTEP), 32'(hstep));
        wr(a_layer(l, L_VSTEP), 32'(vstep));
        wr(a_layer(l, L_HPHASE), 32'(hphase));
        wr(a_layer(l, L_VPHASE), 32'(vphase));
      end
    endtask

    // Full-screen ARGB8888 layer on a 1080p output
    task set_gfx_full(int l, int owner, int zorder, int ring_base);
      set_layer(l, owner, zorder, 0, 0, 0, 1920, 1080, 0, 0, 1920, 1080, 7680, ring_base, 8);
    endtask

    // Write-back capturing blender k at full size
    task set_wb(int src, int fmt, int w, int h, int pitch, bit en = 1);
      wr(a_wb(0), 32'(src << 1) | 32'(en));
      wr(a_wb(1), 32'(fmt));
      wr(a_wb(2), 32'h0200_0000);
      wr(a_wb(3), 32'h0280_0000);
      wr(a_wb(4), {16'(pitch), 16'(pitch)});
      wr(a_wb(5), {16'(h), 16'(w)});
    endtask

    // Compare the reference with COMMIT_STATUS while no commit point is reached
    task check_pending_verdict(int k, string what);
      verdict_t v;
      logic [31:0] status;
      v = ref_check();
      rd(A_COMMIT_STATUS, status);
      expect_eq({what, ": verdict ready"}, status[k], 1);
      expect_eq({what, ": verdict good"}, status[4+k], v.cause[k] == 0);
    endtask

    // Apply what the reference expects of owners with GO at their commit point
    task model_commit_points(bit owners[3], longint cycle, output verdict_t v);
      int shadow_owner[4];
      bit started[TABLES];
      v = ref_check();
      for (int l = 0; l < 4; l++) shadow_owner[l] = sh.layer_r[l][0] & 3;
      for (int k = 0; k < 3; k++) begin
        if (go_m[k] && owners[k]) begin
          if (v.cause[k] == 0) begin
            model_commit(k, v);
            copies_commit(cp, k, cycle, shadow_owner, started);
          end
          go_m[k] = 0;
        end
      end
    endtask

    // Compare the active banks with the reference
    task check_active(string what);
      for (int k = 0; k < 2; k++) begin
        expect_eq($sformatf("%s: out%0d enable", what, k), vif.out_cfg[k].port.enable,
                  act.out_r[k][0][0]);
        expect_eq($sformatf("%s: out%0d hact", what, k), vif.out_cfg[k].port.hact,
                  act.out_r[k][1] & 'hFFFF);
        expect_eq($sformatf("%s: out%0d htotal", what, k), vif.out_cfg[k].port.htotal,
                  act.out_r[k][1] >> 16);
        expect_eq($sformatf("%s: out%0d vact", what, k), vif.out_cfg[k].port.vact,
                  act.out_r[k][3] & 'hFFFF);
        expect_eq($sformatf("%s: out%0d commit line", what, k), vif.out_cfg[k].port.commit_line,
                  act.out_r[k][6] & 'hFFFF);
        expect_eq($sformatf("%s: out%0d bg color", what, k), vif.out_cfg[k].bg_color,
                  act.out_r[k][8]);
        expect_eq($sformatf("%s: out%0d crc expect", what, k), vif.out_cfg[k].port.crc_expect,
                  act.out_r[k][22]);
      end
      for (int l = 0; l < 4; l++) begin
        string n;
        n = $sformatf("%s: layer %0d", what, l);
        expect_eq({n, " owner"}, vif.layer_cfg[l].owner, act.layer_r[l][0] & 3);
        expect_eq({n, " zorder"}, vif.layer_cfg[l].zorder, (act.layer_r[l][0] >> 2) & 3);
        expect_eq({n, " fmt"}, vif.layer_cfg[l].fmt, act.layer_r[l][1] & 'h1F);
        expect_eq({n, " scale"}, vif.layer_cfg[l].scale_en, act.layer_r[l][1][10]);
        expect_eq({n, " rotation"}, vif.layer_cfg[l].rotation, (act.layer_r[l][1] >> 12) & 3);
        expect_eq({n, " vcrop_x"}, vif.layer_cfg[l].vcrop_x, act_derived[l].vcrop_x);
        expect_eq({n, " vcrop_y"}, vif.layer_cfg[l].vcrop_y, act_derived[l].vcrop_y);
        expect_eq({n, " vcrop_w"}, vif.layer_cfg[l].vcrop_w, act_derived[l].vcrop_w);
        expect_eq({n, " vcrop_h"}, vif.layer_cfg[l].vcrop_h, act_derived[l].vcrop_h);
        for (int p = 0; p < 2; p++) begin
          string w;
          w = $sformatf("%s walk %0d", n, p);
          expect_eq({w, " strip_first"}, vif.layer_cfg[l].walk[p].strip_first,
                    act_derived[l].walk[p].strip_first);
          expect_eq({w, " strips"}, vif.layer_cfg[l].walk[p].strips, act_derived[l].walk[p].strips);
          expect_eq({w, " tile_first"}, vif.layer_cfg[l].walk[p].tile_first,
                    act_derived[l].walk[p].tile_first);
          expect_eq({w, " tiles"}, vif.layer_cfg[l].walk[p].tiles, act_derived[l].walk[p].tiles);
          expect_eq({w, " line_first"}, vif.layer_cfg[l].walk[p].line_first,
                    act_derived[l].walk[p].line_first);
          expect_eq({w, " lines"}, vif.layer_cfg[l].walk[p].lines, act_derived[l].walk[p].lines);
          expect_eq({w, " head"}, vif.layer_cfg[l].walk[p].head, act_derived[l].walk[p].head);
          expect_eq({w, " tail"}, vif.layer_cfg[l].walk[p].tail, act_derived[l].walk[p].tail);
        end
        expect_eq({n, " base0"}, vif.layer_cfg[l].base0, act.layer_r[l][2]);
        expect_eq({n, " crop"}, {vif.layer_cfg[l].crop_h, vif.layer_cfg[l].crop_w},
                  act.layer_r[l][6]);
        expect_eq({n, " win"}, {vif.layer_cfg[l].win_y, vif.layer_cfg[l].win_x}, act.layer_r[l][7]);
        expect_eq({n, " ring0 base"}, vif.layer_cfg[l].ring[0].base, act.layer_r[l][12] & 'h3F);
        expect_eq({n, " ring0 size"}, vif.layer_cfg[l].ring[0].size,
                  (act.layer_r[l][12] >> 8) & 'h3F);
        expect_eq({n, " vis"}, vif.layer_cfg[l].vis, act_derived[l].vis);
        if (act_derived[l].vis) begin
          expect_eq({n, " vis_x0"}, vif.layer_cfg[l].vis_x0, act_derived[l].vis_x0);
          expect_eq({n, " vis_x1"}, vif.layer_cfg[l].vis_x1, act_derived[l].vis_x1);
          expect_eq({n, " vis_y0"}, vif.layer_cfg[l].vis_y0, act_derived[l].vis_y0);
          expect_eq({n, " vis_y1"}, vif.layer_cfg[l].vis_y1, act_derived[l].vis_y1);
          expect_eq({n, " src_x"}, vif.layer_cfg[l].src_x, act_derived[l].src_x);
          expect_eq({n, " src_y"}, vif.layer_cfg[l].src_y, act_derived[l].src_y);
          expect_eq({n, " src_w"}, vif.layer_cfg[l].src_w, act_derived[l].src_w);
          expect_eq({n, " src_h"}, vif.layer_cfg[l].src_h, act_derived[l].src_h);
          expect_eq({n, " src_hphase"}, vif.layer_cfg[l].src_hphase,
                    int'(act_derived[l].src_hphase));
          expect_eq({n, " src_vphase"}, vif.layer_cfg[l].src_vphase,
                    int'(act_derived[l].src_vphase));
        end
      end
      expect_eq({what, ": wb enable"}, vif.wb_cfg.enable, act.wb_r[0][0]);
      expect_eq({what, ": wb size"}, {vif.wb_cfg.out_h, vif.wb_cfg.out_w}, act.wb_r[5]);
    endtask

    task check_owners(string what);
      logic [31:0] owners;
      logic [31:0] want;
      want = 0;
      for (int l = 0; l < 4; l++) want |= (act.layer_r[l][0] & 3) << (2 * l);
      rd(A_ACTIVE_OWNERS, owners);
      expect_eq({what, ": ACTIVE_OWNERS"}, owners, want);
    endtask

    // Wait for the verdicts and copies of idle owners, then compare everything
    task settle_and_check(string what, bit owners[3] = '{1, 1, 1});
      verdict_t v;
      logic [31:0] irq_bits;
      logic [31:0] cause;
      bit pending[3];
      logic [1:0] events;
      int ready;
      pending = go_m;

      // Enabled outputs, and outputs whose port runs, commit at a commit-line
      // event in the cycle the verdict turns ready
      ready   = int'(verdict_ready_cycle());
      events  = '0;
      for (int k = 0; k < 2; k++)
        events[k] = go_m[k] && owners[k] && (act.out_r[k][0][0] || vif.port_running[k]);
      if (events != '0) begin
        to_cycle(ready);
        vif.commit_evt = events;
        @(negedge vif.clk);
        vif.commit_evt = '0;
      end
      while (vif.cyc < ready + 8) @(negedge vif.clk);
      model_commit_points(owners, ready, v);
      for (int k = 0; k < 3; k++) if (pending[k] && owners[k]) last_restart = ready;
      wait_cycles(TABLE_COPY_MAX + 8);
      rd(A_IRQ_STATUS, irq_bits);
      for (int k = 0; k < 3; k++) begin
        if (pending[k] && owners[k]) begin
          if (v.cause[k] == 0) good_count++;
          else bad_count++;
          expect_eq($sformatf("%s: COMMIT irq of owner %0d", what, k), irq_bits[k],
                    v.cause[k] == 0);
          expect_eq($sformatf("%s: REJECT irq of owner %0d", what, k), irq_bits[3+k],
                    v.cause[k] != 0);
          if (v.cause[k] != 0) begin
            rd(a_reject(k), cause);
            expect_eq($sformatf("%s: REJECT_CAUSE of owner %0d", what, k), cause,
                      (v.layers[k] << 16) | v.cause[k]);
          end
        end
      end
      wr(A_IRQ_STATUS, irq_bits & 32'h3F);
      rd_check(A_GO, {29'h0, go_m[2], go_m[1], go_m[0]}, {what, ": GO"});
      check_active(what);
      check_owners(what);
    endtask

    `include "tb_regs_tests.svh"
    `include "tb_regs_rot_tests.svh"

    // Run one test by name
    task run(string name);
      test_name = name;
      $display("tb_regs: test %s", test_name);
      clear_copies();
      fork
        monitor();
      join_none
      core_reset(5);
      wait_cycles(2);
      case (test_name)
        "apb": test_apb();
        "status": test_status();
        "rules": test_rules();
        "undefined_fmt": test_undefined_fmt();
        "wb_rules": test_wb_rules();
        "wb_commit_wait": test_wb_commit_wait();
        "derived": test_derived();
        "random": test_random();
        "latency": test_latency();
        "commit_race": test_commit_race();
        "ownership": test_ownership();
        "rings": test_rings();
        "interlaced": test_interlaced();
        "tables": test_tables();
        "reset": test_reset();
        "go_windows": test_go_windows();
        "rot_rules": test_rot_rules();
        "rot_derived": test_rot_derived();
        "rot_random": test_rot_random();
        default: begin
          expect_true($sformatf("unknown test %s", test_name), 0);
        end
      endcase
      wait_cycles(4);
      if (errors == 0 && checks > 0) $display("PASS: %s, %0d checks", test_name, checks);
      else $display("FAIL: %s, %0d of %0d checks failed", test_name, errors, checks);
    endtask

  endclass

endpackage
