# mdp_fetch_ret: reads in flight, beats credited by ID, errors contained

[tasks]
legal_slave
any_slave

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_fifo.sv mdp_fetch_ret.sv --top mdp_fetch_ret -G MAX_READS=2 -G LOST_CYCLES=8
legal_slave: read_slang mdp_pkg.sv formal_fetch_ret.sv --top formal_fetch_ret -G MAX_READS=2 -G LOST_CYCLES=8 -G LEGAL_SLAVE=1
any_slave: read_slang mdp_pkg.sv formal_fetch_ret.sv --top formal_fetch_ret -G MAX_READS=2 -G LOST_CYCLES=8 -G LEGAL_SLAVE=0
prep -flatten -top formal_fetch_ret
# Case tables become ROMs, whose contents induction would leave free
memory_map -rom-only

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_fifo.sv
../../rtl/mdp_fetch_ret.sv
../../dv/formal/formal_fetch_ret.sv
