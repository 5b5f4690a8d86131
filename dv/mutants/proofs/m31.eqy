# Video port mutant m31 equivalence

# next_field_r leaves the timing generator only for the output stage's header
# assertion, which synthesis drops, so the port is checked as a whole. At
# mdp_vp_timing alone o_next_field shows the reset value until a settings load.
# The unchanged crossings, FIFO and writer are black boxes, whose inputs eqy
# still proves equal.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy rtl/mdp_pkg.sv rtl/mdp_sync.sv rtl/mdp_reset_sync.sv rtl/mdp_pulse_sync.sv rtl/mdp_word_sync.sv rtl/mdp_afifo.sv rtl/mdp_ram_1p.sv rtl/mdp_vp_timing.sv rtl/mdp_vp_output.sv rtl/mdp_vp_writer.sv rtl/mdp_vp.sv --top mdp_vp
hierarchy -top mdp_vp
blackbox mdp_sync* mdp_reset_sync* mdp_pulse_sync* mdp_word_sync* mdp_afifo* mdp_ram_1p* mdp_vp_writer*
flatten
prep -top mdp_vp

[gate]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy rtl/mdp_pkg.sv rtl/mdp_sync.sv rtl/mdp_reset_sync.sv rtl/mdp_pulse_sync.sv rtl/mdp_word_sync.sv rtl/mdp_afifo.sv rtl/mdp_ram_1p.sv build/eqy/m31/mdp_vp_timing.sv rtl/mdp_vp_output.sv rtl/mdp_vp_writer.sv rtl/mdp_vp.sv --top mdp_vp
hierarchy -top mdp_vp
blackbox mdp_sync* mdp_reset_sync* mdp_pulse_sync* mdp_word_sync* mdp_afifo* mdp_ram_1p* mdp_vp_writer*
flatten
prep -top mdp_vp

# Leave to sby the one partition on which the SAT run stalls
[strategy sat]
use sat
depth 5
noapply mdp_vp.u_output.i_vsync

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
