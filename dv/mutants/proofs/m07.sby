# Post-processing mutant m07 proof

# The reset value of pair_odd_r is replaced by x. The outputs must never be
# x, so the reset value (1'b0 in the design, 1'b1 in m07) never reaches them.
# Assumptions:
# - the first beat accepted after a reset or a frame start carries sol, as
#   every beat stream of the blender does;
# - the output queue pointers start on existing entries (any other initial
#   state is allowed).
# The gamma tables are cut to free values once their inputs are shown to be
# outside the fan-out of pair_odd_r.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --ignore-assertions mdp_pkg.sv mdp_fifo.sv mdp_ram_1p.sv mdp_post_matrix.sv mdp_post_gamma.sv mdp_post.sv m07_probe.sv --top mdp_post
prep -top mdp_post
memory -nomap -nordff
select -assert-none w:pair_odd_r %co* n:u_gamma.* %i
cutpoint t:$mem_v2 n:u_gamma.* %i
memory_map
opt_expr -keepdc
opt_clean
add -assume u_m07_probe.ok_protocol
add -assume u_m07_probe.ok_start
add -assert u_m07_probe.ok_pointers
add -assert u_m07_probe.ok_position
add -assert u_m07_probe.ok_pipe
add -assert u_m07_probe.ok_beat
add -assert u_m07_probe.ok_queue
add -assert u_m07_probe.ok_ports
async2sync
formalff -clk2ff -ff2anyinit
dffunmap
xprop -formal -assume-def-inputs
opt_clean

[files]
rtl/mdp_pkg.sv
rtl/mdp_fifo.sv
rtl/mdp_ram_1p.sv
rtl/mdp_post_matrix.sv
rtl/mdp_post_gamma.sv
mdp_post.sv build/xprop/m07/mdp_post.sv
dv/mutants/proofs/m07_probe.sv
