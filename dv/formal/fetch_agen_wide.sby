# mdp_fetch_agen: bursts inside the surface window and inside 128-byte blocks,
# at full widths, with the harness of fetch_agen

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_fetch_agen.sv --top mdp_fetch_agen -G CHROMA=0
read_slang mdp_pkg.sv formal_fetch_agen.sv --top formal_fetch_agen -G CHROMA=0 -G LEMMAS=1 -G LINKS=1
prep -flatten -top formal_fetch_agen
# Case tables become ROMs, whose contents induction would leave free
memory_map -rom-only
# Tie the state inputs to the generator's registers. Rows of the crop are
# not latched for a luma plane, so those are tied to the reference's own copies.
delete -port w:i_state_*
connect -set i_state_state u_agen.state_r
connect -set i_state_strip_state u_agen.strip_state_r
connect -set i_state_step u_agen.step_r
connect -set i_state_next_row u_agen.next_row_r
connect -set i_state_row_left u_agen.row_left_r
connect -set i_state_rows_left u_agen.rows_left_r
connect -set i_state_row_beats u_agen.row_beats_r
connect -set i_state_x_end u_agen.x_end_r
connect -set i_state_x_last u_agen.x_last_r
connect -set i_state_crop_x_last u_agen.crop_x_last_r
connect -set i_state_unit_first u_agen.unit_first_r
connect -set i_state_unit_last u_agen.unit_last_r
connect -set i_state_row_first u_agen.row_first_r
connect -set i_state_byte_first u_agen.byte_first_r
connect -set i_state_byte_last u_agen.byte_last_r
connect -set i_state_rows u_agen.rows_r
connect -set i_state_first_beat u_agen.first_beat_r
connect -set i_state_row_offset u_agen.row_offset_r
connect -set i_state_step_beats u_agen.step_beats_r
connect -set i_state_row_beat u_agen.row_beat_r
connect -set i_state_src_x u_agen.src_x_r
connect -set i_state_src_y u_agen.src_y_r
connect -set i_state_src_w u_agen.src_w_r
connect -set i_state_src_h u_agen.src_h_r
connect -set i_state_crop_x u_agen.crop_x_r
connect -set i_state_crop_y crop_y_r
connect -set i_state_crop_w u_agen.crop_w_r
connect -set i_state_crop_h crop_h_r
connect -set i_state_base_beat u_agen.base_beat_r
connect -set i_state_pitch u_agen.pitch_r
connect -set i_state_unit_bytes u_agen.unit_bytes_r
connect -set i_state_by_sample u_agen.by_sample_r
connect -set i_state_field_fetch u_agen.field_fetch_r
connect -set i_state_parity u_agen.parity_r
# The solver cannot work through the multipliers at this size, so every
# product becomes a free value, bound only by the facts that fetch_agen_facts
# proves of the real products. The copy of the generator's product in the
# harness is merged into the generator's own first, so that the fact about it
# binds the generator.
opt_merge
cutpoint t:$mul

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_fetch_agen.sv
../../dv/formal/formal_fetch_agen.sv
