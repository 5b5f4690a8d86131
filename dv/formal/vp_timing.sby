# mdp_vp_timing with mdp_vp_output: port timing independent of the FIFO

[tasks]
any_settings
checked_settings

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_vp_timing.sv --top mdp_vp_timing
read_slang --ignore-assertions mdp_pkg.sv mdp_vp_output.sv --top mdp_vp_output
any_settings: read_slang mdp_pkg.sv formal_vp_timing.sv --top formal_vp_timing -G CHECKED=0
checked_settings: read_slang mdp_pkg.sv formal_vp_timing.sv --top formal_vp_timing -G CHECKED=1
prep -flatten -top formal_vp_timing
# Tie the registers of both timing generators to the harness
delete -port w:i_load w:i_pend_cfg w:i_stage_a w:i_stage_b w:i_stage_c w:i_live
connect -set i_load[2] u_timing0.pend_r
connect -set i_load[1:0] u_timing0.prep_r
connect -set i_load[5] u_timing1.pend_r
connect -set i_load[4:3] u_timing1.prep_r
connect -set i_pend_cfg[301:0] u_timing0.pend_cfg_r
connect -set i_pend_cfg[603:302] u_timing1.pend_cfg_r
connect -set i_stage_a[203:188] u_timing0.a_s1_r
connect -set i_stage_a[187:170] u_timing0.a_c_f1_r
connect -set i_stage_a[169:152] u_timing0.a_fevt_r
connect -set i_stage_a[151:134] u_timing0.a_vs_vt0_r
connect -set i_stage_a[133:116] u_timing0.a_ve_vt0_r
connect -set i_stage_a[115:98] u_timing0.a_vs_vt1_r
connect -set i_stage_a[97:80] u_timing0.a_ve_vt1_r
connect -set i_stage_a[79:64] u_timing0.a_ht2m1_r
connect -set i_stage_a[63:48] u_timing0.a_hact2m1_r
connect -set i_stage_a[47:32] u_timing0.a_vactm1_r
connect -set i_stage_a[31:16] u_timing0.a_vt0m1_r
connect -set i_stage_a[15:0] u_timing0.a_vt1m1_r
connect -set i_stage_a[407:392] u_timing1.a_s1_r
connect -set i_stage_a[391:374] u_timing1.a_c_f1_r
connect -set i_stage_a[373:356] u_timing1.a_fevt_r
connect -set i_stage_a[355:338] u_timing1.a_vs_vt0_r
connect -set i_stage_a[337:320] u_timing1.a_ve_vt0_r
connect -set i_stage_a[319:302] u_timing1.a_vs_vt1_r
connect -set i_stage_a[301:284] u_timing1.a_ve_vt1_r
connect -set i_stage_a[283:268] u_timing1.a_ht2m1_r
connect -set i_stage_a[267:252] u_timing1.a_hact2m1_r
connect -set i_stage_a[251:236] u_timing1.a_vactm1_r
connect -set i_stage_a[235:220] u_timing1.a_vt0m1_r
connect -set i_stage_a[219:204] u_timing1.a_vt1m1_r
connect -set i_stage_b[33] u_timing0.b_wrap1_r
connect -set i_stage_b[32:17] u_timing0.b_p1_r
connect -set i_stage_b[16] u_timing0.b_c_field_r
connect -set i_stage_b[15:0] u_timing0.b_c_line_r
connect -set i_stage_b[67] u_timing1.b_wrap1_r
connect -set i_stage_b[66:51] u_timing1.b_p1_r
connect -set i_stage_b[50] u_timing1.b_c_field_r
connect -set i_stage_b[49:34] u_timing1.b_c_line_r
connect -set i_stage_c[223:208] u_timing0.c_c_line1_r
connect -set i_stage_c[207:156] u_timing0.c_own0_r
connect -set i_stage_c[155:104] u_timing0.c_own1_r
connect -set i_stage_c[103:52] u_timing0.c_wrap0_r
connect -set i_stage_c[51:0] u_timing0.c_wrap1_r
connect -set i_stage_c[447:432] u_timing1.c_c_line1_r
connect -set i_stage_c[431:380] u_timing1.c_own0_r
connect -set i_stage_c[379:328] u_timing1.c_own1_r
connect -set i_stage_c[327:276] u_timing1.c_wrap0_r
connect -set i_stage_c[275:224] u_timing1.c_wrap1_r
connect -set i_live[660:359] u_timing0.cfg_r
connect -set i_live[358] u_timing0.running_r
connect -set i_live[357:342] u_timing0.ht2m1_r
connect -set i_live[341:326] u_timing0.hact2m1_r
connect -set i_live[325:310] u_timing0.vactm1_r
connect -set i_live[309:294] u_timing0.vt0m1_r
connect -set i_live[293:278] u_timing0.vt1m1_r
connect -set i_live[277] u_timing0.c_field_r
connect -set i_live[276:261] u_timing0.c_line_r
connect -set i_live[260:243] u_timing0.fevt_line_r
connect -set i_live[242:139] u_timing0.own_r
connect -set i_live[138:35] u_timing0.wrap_r
connect -set i_live[34:19] u_timing0.h_r
connect -set i_live[18:3] u_timing0.v_r
connect -set i_live[2] u_timing0.field_r
connect -set i_live[1] u_timing0.next_first_r
connect -set i_live[0] u_timing0.next_field_r
connect -set i_live[1321:1020] u_timing1.cfg_r
connect -set i_live[1019] u_timing1.running_r
connect -set i_live[1018:1003] u_timing1.ht2m1_r
connect -set i_live[1002:987] u_timing1.hact2m1_r
connect -set i_live[986:971] u_timing1.vactm1_r
connect -set i_live[970:955] u_timing1.vt0m1_r
connect -set i_live[954:939] u_timing1.vt1m1_r
connect -set i_live[938] u_timing1.c_field_r
connect -set i_live[937:922] u_timing1.c_line_r
connect -set i_live[921:904] u_timing1.fevt_line_r
connect -set i_live[903:800] u_timing1.own_r
connect -set i_live[799:696] u_timing1.wrap_r
connect -set i_live[695:680] u_timing1.h_r
connect -set i_live[679:664] u_timing1.v_r
connect -set i_live[663] u_timing1.field_r
connect -set i_live[662] u_timing1.next_first_r
connect -set i_live[661] u_timing1.next_field_r
# Tie the line mode and taken flag of both output stages to the harness
checked_settings: delete -port w:i_output
checked_settings: connect -set i_output[5:4] u_output1.mode_r
checked_settings: connect -set i_output[3] u_output1.taken_r
checked_settings: connect -set i_output[2:1] u_output0.mode_r
checked_settings: connect -set i_output[0] u_output0.taken_r

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_vp_timing.sv
../../rtl/mdp_vp_output.sv
../../dv/formal/formal_vp_timing.sv
