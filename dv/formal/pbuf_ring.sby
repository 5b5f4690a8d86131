# mdp_pbuf_ring: levels within the ring, beats and reads inside the ring space

[options]
mode prove


[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_ring.sv --top mdp_pbuf_ring
read_slang mdp_pkg.sv formal_pbuf_ring.sv --top formal_pbuf_ring
prep -flatten -top formal_pbuf_ring

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_pbuf_ring.sv
../../dv/formal/formal_pbuf_ring.sv
