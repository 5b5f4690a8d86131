# mdp_afifo: order, flags, nothing lost or duplicated, any clock ratio

[tasks]
first_reset
any_reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_sync.sv mdp_reset_sync.sv mdp_afifo.sv --top mdp_afifo -G WIDTH=1 -G DEPTH=4
first_reset: read_slang formal_afifo.sv --top formal_afifo -G WIDTH=1 -G DEPTH=4 -G ANY_RESET=0
any_reset: read_slang formal_afifo.sv --top formal_afifo -G WIDTH=1 -G DEPTH=4 -G ANY_RESET=1
prep -flatten -top formal_afifo
any_reset: chformal -remove c:*flag_exact*
delete -port w:i_wr_live w:i_rd_live
connect -set i_wr_live u_afifo.wr_xrst_n
connect -set i_rd_live u_afifo.rd_xrst_n
select -set global w:i_gclk %x:+[CLK] t:$dff %i
formalff -clk2ff @global

[files]
../../rtl/mdp_sync.sv
../../rtl/mdp_reset_sync.sv
../../rtl/mdp_afifo.sv
../../dv/formal/formal_afifo.sv
