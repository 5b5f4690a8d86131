# mdp_wb_axi: AW and W handshakes, 64-write limit, release at AW, idle gap, early responses

[tasks]
legal_slave
stray_response

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_wb_pkg.sv mdp_wb_axi.sv --top mdp_wb_axi
legal_slave: read_slang mdp_pkg.sv mdp_wb_pkg.sv formal_wb_axi.sv --top formal_wb_axi -G STRAY_B=0
stray_response: read_slang mdp_pkg.sv mdp_wb_pkg.sv formal_wb_axi.sv --top formal_wb_axi -G STRAY_B=1
prep -flatten -top formal_wb_axi
delete -port w:i_state_*
connect -set i_state_outstanding u_axi.outstanding_r
connect -set i_state_written u_axi.written_r
connect -set i_state_early u_axi.early_r

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_wb_pkg.sv
../../rtl/mdp_wb_axi.sv
../../dv/formal/formal_wb_axi.sv
