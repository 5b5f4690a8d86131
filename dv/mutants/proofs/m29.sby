# Write-back mutant m29 proof

# The default of src_h_in, which only the undefined SOURCE codes 6 and 7
# leave in place, is replaced by x. Those codes never make source_ok true, so
# no frame is accepted and nothing latches the value. The state and the
# outputs must never be x, from any initial state and for any inputs, so the
# default ('0 in the design, '1 in m29) never reaches them.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --ignore-assertions mdp_pkg.sv mdp_wb_pkg.sv mdp_wb_ctrl.sv m29_probe.sv --top mdp_wb_ctrl
prep -top mdp_wb_ctrl
opt_expr -keepdc
opt_clean
add -assert u_m29_probe.ok_state
add -assert u_m29_probe.ok_ports
async2sync
formalff -clk2ff -ff2anyinit
dffunmap
xprop -formal -assume-def-inputs
opt_clean

[files]
rtl/mdp_pkg.sv
rtl/mdp_wb_pkg.sv
mdp_wb_ctrl.sv build/eqy/m29/mdp_wb_ctrl.sv
dv/mutants/proofs/m29_probe.sv
