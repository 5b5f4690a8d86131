# mdp_vp_writer: a line of at most MAX_LINE_PAIRS beats in an enabled frame, or any line of a disabled one, never reaches the hold of the write address

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions mdp_pkg.sv formal_ram_free.sv mdp_vp_writer.sv --top mdp_vp_writer
read_slang mdp_pkg.sv formal_vp_writer.sv --top formal_vp_writer -G LINES=1
hierarchy -top formal_vp_writer
proc
flatten
delete -port w:i_frame w:i_store w:i_wr_addr
connect -set i_frame u_writer.frame_r
connect -set i_store u_writer.store
connect -set i_wr_addr u_writer.wr_addr_r
prep -top formal_vp_writer
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_vp_writer.sv
../../dv/formal/formal_ram_free.sv
../../dv/formal/formal_vp_writer.sv
