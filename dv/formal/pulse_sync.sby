# mdp_pulse_sync: every pulse delivered once, within a bound, any clock ratio

[tasks]
first_reset
any_reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_sync.sv mdp_reset_sync.sv mdp_pulse_sync.sv --top mdp_pulse_sync
first_reset: read_slang formal_pulse_sync.sv --top formal_pulse_sync -G ANY_RESET=0
any_reset: read_slang formal_pulse_sync.sv --top formal_pulse_sync -G ANY_RESET=1
prep -flatten -top formal_pulse_sync
delete -port w:i_src_live w:i_dst_live
connect -set i_src_live u_pulse_sync.src_xrst_n
connect -set i_dst_live u_pulse_sync.dst_xrst_n
select -set global w:i_gclk %x:+[CLK] t:$dff %i
formalff -clk2ff @global

[files]
../../rtl/mdp_sync.sv
../../rtl/mdp_reset_sync.sv
../../rtl/mdp_pulse_sync.sv
../../dv/formal/formal_pulse_sync.sv
