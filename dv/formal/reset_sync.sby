# mdp_reset_sync: a reset of one domain is never missed, any clock ratio

[tasks]
reset_seen
hold_shared

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_sync.sv mdp_reset_sync.sv --top mdp_reset_sync
read_slang formal_reset_sync.sv --top formal_reset_sync
prep -flatten -top formal_reset_sync
reset_seen: chformal -remove c:*hold_shared*
hold_shared: chformal -remove c:*reset_reaches* c:*released_after*
select -set global w:i_gclk %x:+[CLK] t:$dff %i
formalff -clk2ff @global

[files]
../../rtl/mdp_sync.sv
../../rtl/mdp_reset_sync.sv
../../dv/formal/formal_reset_sync.sv
