# Blender mutant m05 proof

# The unused-slot default of slot_layer is replaced by x. The outputs must
# never be x, from any initial state and for any inputs, so the default
# ('0 in the design, '1 in m05) never reaches them.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --ignore-assertions mdp_pkg.sv mdp_fifo.sv mdp_blend_walk.sv mdp_blend_source.sv mdp_blend_stage.sv mdp_blend.sv m05_probe.sv --top mdp_blend
prep -top mdp_blend
memory -nomap -nordff
memory_map
opt_expr -keepdc
opt_clean
add -assert u_m05_probe.ok_bank
add -assert u_m05_probe.ok_join
add -assert u_m05_probe.ok_source
add -assert u_m05_probe.ok_delay
add -assert u_m05_probe.ok_stage
add -assert u_m05_probe.ok_queue
add -assert u_m05_probe.ok_ports
async2sync
formalff -clk2ff -ff2anyinit
dffunmap
xprop -formal -assume-def-inputs
opt_clean

[files]
rtl/mdp_pkg.sv
rtl/mdp_fifo.sv
rtl/mdp_blend_walk.sv
rtl/mdp_blend_source.sv
rtl/mdp_blend_stage.sv
mdp_blend.sv build/xprop/m05/mdp_blend.sv
dv/mutants/proofs/m05_probe.sv
