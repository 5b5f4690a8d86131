# mdp_pbuf_stage: every staged beat written once, with its fields, in plane order

[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_stage.sv --top mdp_pbuf_stage -G DEPTH=3
depth3: read_slang mdp_pkg.sv formal_pbuf_stage.sv --top formal_pbuf_stage -G DEPTH=3
depth4: read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_stage.sv --top mdp_pbuf_stage -G DEPTH=4
depth4: read_slang mdp_pkg.sv formal_pbuf_stage.sv --top formal_pbuf_stage -G DEPTH=4
prep -flatten -top formal_pbuf_stage

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_pbuf_stage.sv
../../dv/formal/formal_pbuf_stage.sv
