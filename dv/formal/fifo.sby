# mdp_fifo: order, flags, nothing lost or duplicated

[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions mdp_fifo.sv --top mdp_fifo -G WIDTH=4 -G DEPTH=3
depth3: read_slang formal_fifo.sv --top formal_fifo -G WIDTH=4 -G DEPTH=3
depth4: read_slang --ignore-assertions mdp_fifo.sv --top mdp_fifo -G WIDTH=4 -G DEPTH=4
depth4: read_slang formal_fifo.sv --top formal_fifo -G WIDTH=4 -G DEPTH=4
prep -flatten -top formal_fifo

[files]
../../rtl/mdp_fifo.sv
../../dv/formal/formal_fifo.sv
