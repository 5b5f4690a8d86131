# mdp_pulse_sync: every pulse delivered once, within a bound, any clock ratio

[tasks]
first_reset
any_reset
timer

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
~timer: read_slang --ignore-assertions mdp_sync.sv mdp_reset_sync.sv mdp_pulse_sync.sv --top mdp_pulse_sync
# The delivery timer belongs to the simulation checks, so it is read without SYNTHESIS and kept
timer: read_slang -U SYNTHESIS --ignore-assertions mdp_sync.sv mdp_reset_sync.sv mdp_pulse_sync.sv --top mdp_pulse_sync
first_reset: read_slang formal_pulse_sync.sv --top formal_pulse_sync -G ANY_RESET=0
any_reset: read_slang formal_pulse_sync.sv --top formal_pulse_sync -G ANY_RESET=1
timer: read_slang formal_pulse_sync.sv --top formal_pulse_sync -G ANY_RESET=1 -G TIMER=1
timer: setattr -set keep 1 mdp_pulse_sync/w:dst_wait_r
prep -flatten -top formal_pulse_sync
delete -port w:i_src_live w:i_dst_live
connect -set i_src_live u_pulse_sync.src_xrst_n
connect -set i_dst_live u_pulse_sync.dst_xrst_n
timer: delete -port w:i_dst_wait w:i_dst_seen w:i_src_req
timer: connect -set i_dst_wait u_pulse_sync.dst_wait_r
timer: connect -set i_dst_seen u_pulse_sync.dst_req_seen_r
timer: connect -set i_src_req u_pulse_sync.src_req_r
select -set global w:i_gclk %x:+[CLK] t:$dff %i
formalff -clk2ff @global

[files]
../../rtl/mdp_sync.sv
../../rtl/mdp_reset_sync.sv
../../rtl/mdp_pulse_sync.sv
../../dv/formal/formal_pulse_sync.sv
