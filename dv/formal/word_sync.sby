# mdp_word_sync: every word delivered once, in order, with its value, within a bound, any clock ratio

[tasks]
first_reset
any_reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_sync.sv mdp_reset_sync.sv mdp_pulse_sync.sv mdp_word_sync.sv --top mdp_word_sync -G WIDTH=4
first_reset: read_slang formal_word_sync.sv --top formal_word_sync -G ANY_RESET=0
any_reset: read_slang formal_word_sync.sv --top formal_word_sync -G ANY_RESET=1
prep -flatten -top formal_word_sync
delete -port w:i_src_live w:i_dst_live
connect -set i_src_live u_word_sync.u_pulse.src_xrst_n
connect -set i_dst_live u_word_sync.u_pulse.dst_xrst_n
select -set global w:i_gclk %x:+[CLK] t:$dff %i
formalff -clk2ff @global

[files]
../../rtl/mdp_sync.sv
../../rtl/mdp_reset_sync.sv
../../rtl/mdp_pulse_sync.sv
../../rtl/mdp_word_sync.sv
../../dv/formal/formal_word_sync.sv
