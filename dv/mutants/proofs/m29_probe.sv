// Write-back control invariants for the m29 proof

module m29_probe
  import mdp_pkg::*;
(
    input logic [4095:0] i_state,
    input logic [4095:0] i_ports
);

  // Flag unknown bits in each group
  function automatic logic known(input logic [4095:0] value);
    return (^value) !== 1'bx;
  endfunction

  (* keep *) logic ok_state;
  (* keep *) logic ok_ports;

  assign ok_state = known(i_state);
  assign ok_ports = known(i_ports);

endmodule

bind mdp_wb_ctrl m29_probe u_m29_probe (
    .i_state(4096'({state_r, field_r, empty_r, latest_copy_r, copy_run_r, copy_r, interlaced_r,
                    src_w_r, src_h_r, w_r, h_r, vphase1_r, cfg_r})),
    .i_ports(4096'({o_cfg, o_copy, o_interlaced, o_src_w, o_src_h, o_w, o_h, o_vphase1, o_clear,
                    o_capture, o_drop, o_alloc_en, o_issue_en, o_flush, o_busy, o_done, o_overflow,
                    o_error, o_skip}))
);
