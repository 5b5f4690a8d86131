# mdp_fetch_agen: strip walk of a rotated plane, every burst one whole tile of
# the plane's window, in walk order, each tile once, and the walk ends

[tasks]
luma
chroma

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
luma: read_slang --ignore-assertions mdp_pkg.sv mdp_fetch_agen.sv --top mdp_fetch_agen -G CHROMA=0
luma: read_slang mdp_pkg.sv formal_fetch_agen_strip.sv --top formal_fetch_agen_strip -G CHROMA=0
chroma: read_slang --ignore-assertions mdp_pkg.sv mdp_fetch_agen.sv --top mdp_fetch_agen -G CHROMA=1
chroma: read_slang mdp_pkg.sv formal_fetch_agen_strip.sv --top formal_fetch_agen_strip -G CHROMA=1
prep -flatten -top formal_fetch_agen_strip
# Case tables become ROMs, whose contents induction would leave free
memory_map -rom-only
# Tie the state inputs to the generator's registers
delete -port w:i_state_*
connect -set i_state_state u_agen.state_r
connect -set i_state_strip_state u_agen.strip_state_r
connect -set i_state_strip_step u_agen.strip_step_r
connect -set i_state_strip_up u_agen.strip_up_r
connect -set i_state_strip_first u_agen.strip_first_r
connect -set i_state_strips u_agen.strips_r
connect -set i_state_tile_first u_agen.tile_first_r
connect -set i_state_tiles u_agen.tiles_r
connect -set i_state_base_tile u_agen.base_tile_r
connect -set i_state_pitch_tiles u_agen.pitch_tiles_r
connect -set i_state_tile_offset u_agen.tile_offset_r
connect -set i_state_first_tile u_agen.first_tile_r
connect -set i_state_tile u_agen.tile_r
connect -set i_state_strip_tile u_agen.strip_tile_r
connect -set i_state_tiles_left u_agen.tiles_left_r
connect -set i_state_strips_left u_agen.strips_left_r

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_fetch_agen.sv
../../dv/formal/formal_fetch_agen_strip.sv
