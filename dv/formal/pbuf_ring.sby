# mdp_pbuf_ring: levels within the ring, beats and reads inside the ring space,
# urgency only while the frame is owed, free space and request counting the
# reservation in flight

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_ring.sv --top mdp_pbuf_ring
read_slang mdp_pkg.sv formal_pbuf_ring.sv --top formal_pbuf_ring
prep -flatten -top formal_pbuf_ring
delete -port w:i_state_*
connect -set i_state_base u_ring.base_r
connect -set i_state_size u_ring.size_r
connect -set i_state_wr u_ring.wr_r
connect -set i_state_rd u_ring.rd_r
connect -set i_state_awaited u_ring.awaited_r
connect -set i_state_urgent u_ring.urgent_r
connect -set i_state_low u_ring.low_r
connect -set i_state_high u_ring.high_r
connect -set i_state_used u_ring.used_r

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_pbuf_ring.sv
../../dv/formal/formal_pbuf_ring.sv
