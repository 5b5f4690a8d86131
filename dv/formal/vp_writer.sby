# mdp_vp_writer: the read address stays within the line, and every push reads on or ends the line

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions mdp_pkg.sv formal_ram_free.sv mdp_vp_writer.sv --top mdp_vp_writer
read_slang mdp_pkg.sv formal_vp_writer.sv --top formal_vp_writer
hierarchy -top formal_vp_writer
proc
flatten
delete -port w:i_rd_full w:i_rd_done w:i_rd_issue w:i_data_push w:i_rd_addr w:i_rd_len w:i_rd_dvalid w:i_rd_hdr
connect -set i_rd_full u_writer.rd_full
connect -set i_rd_done u_writer.rd_done
connect -set i_rd_issue u_writer.rd_issue
connect -set i_data_push u_writer.data_push
connect -set i_rd_addr u_writer.rd_addr_r
connect -set i_rd_len u_writer.rd_len
connect -set i_rd_dvalid u_writer.rd_dvalid_r
connect -set i_rd_hdr u_writer.rd_hdr_r
prep -top formal_vp_writer
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_vp_writer.sv
../../dv/formal/formal_ram_free.sv
../../dv/formal/formal_vp_writer.sv
