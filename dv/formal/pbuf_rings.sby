# mdp_pbuf: the reserved-space accounts of each plane's ring, the groups ring0
# to ring5 of the write-side proof (see pbuf.sby and formal_pbuf.sv), in a
# proof of their own so that each proof stays within the time limit; layers
# are rotated or not, as in pbuf.sby

[tasks]
ring0
ring1
ring2
ring3
ring4
ring5

[options]
mode prove
depth 2

[engines]
ring0: smtbmc yices
ring1: smtbmc yices
ring2: smtbmc yices
ring3: smtbmc yices
ring4: smtbmc yices
ring5: smtbmc yices

[script]
read_slang --ignore-assertions mdp_pkg.sv formal_ram_free.sv mdp_pbuf_pass.sv mdp_pbuf_ring.sv mdp_pbuf_stage.sv mdp_pbuf_ram.sv mdp_pbuf.sv --top mdp_pbuf -G STAGE_DEPTH=4
ring0: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=8
ring1: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=16
ring2: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=32
ring3: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=64
ring4: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=128
ring5: read_slang mdp_pkg.sv formal_pbuf.sv --top formal_pbuf -G DEPTH=4 -G CHECK=256
hierarchy -top formal_pbuf
proc
flatten
# Tie the state inputs to the buffer's registers and wires
delete -port w:i_state_*
connect -set i_state_ring_base[11:0] u_pbuf.g_plane[0].u_ring.base_r
connect -set i_state_ring_base[23:12] u_pbuf.g_plane[1].u_ring.base_r
connect -set i_state_ring_base[35:24] u_pbuf.g_plane[2].u_ring.base_r
connect -set i_state_ring_base[47:36] u_pbuf.g_plane[3].u_ring.base_r
connect -set i_state_ring_base[59:48] u_pbuf.g_plane[4].u_ring.base_r
connect -set i_state_ring_base[71:60] u_pbuf.g_plane[5].u_ring.base_r
connect -set i_state_ring_size[11:0] u_pbuf.g_plane[0].u_ring.size_r
connect -set i_state_ring_size[23:12] u_pbuf.g_plane[1].u_ring.size_r
connect -set i_state_ring_size[35:24] u_pbuf.g_plane[2].u_ring.size_r
connect -set i_state_ring_size[47:36] u_pbuf.g_plane[3].u_ring.size_r
connect -set i_state_ring_size[59:48] u_pbuf.g_plane[4].u_ring.size_r
connect -set i_state_ring_size[71:60] u_pbuf.g_plane[5].u_ring.size_r
connect -set i_state_ring_wr[11:0] u_pbuf.g_plane[0].u_ring.wr_r
connect -set i_state_ring_wr[23:12] u_pbuf.g_plane[1].u_ring.wr_r
connect -set i_state_ring_wr[35:24] u_pbuf.g_plane[2].u_ring.wr_r
connect -set i_state_ring_wr[47:36] u_pbuf.g_plane[3].u_ring.wr_r
connect -set i_state_ring_wr[59:48] u_pbuf.g_plane[4].u_ring.wr_r
connect -set i_state_ring_wr[71:60] u_pbuf.g_plane[5].u_ring.wr_r
connect -set i_state_ring_level[11:0] u_pbuf.g_plane[0].u_ring.level_r
connect -set i_state_ring_level[23:12] u_pbuf.g_plane[1].u_ring.level_r
connect -set i_state_ring_level[35:24] u_pbuf.g_plane[2].u_ring.level_r
connect -set i_state_ring_level[47:36] u_pbuf.g_plane[3].u_ring.level_r
connect -set i_state_ring_level[59:48] u_pbuf.g_plane[4].u_ring.level_r
connect -set i_state_ring_level[71:60] u_pbuf.g_plane[5].u_ring.level_r
connect -set i_state_ring_used[11:0] u_pbuf.g_plane[0].u_ring.used_r
connect -set i_state_ring_used[23:12] u_pbuf.g_plane[1].u_ring.used_r
connect -set i_state_ring_used[35:24] u_pbuf.g_plane[2].u_ring.used_r
connect -set i_state_ring_used[47:36] u_pbuf.g_plane[3].u_ring.used_r
connect -set i_state_ring_used[59:48] u_pbuf.g_plane[4].u_ring.used_r
connect -set i_state_ring_used[71:60] u_pbuf.g_plane[5].u_ring.used_r
connect -set i_state_ring_free[11:0] u_pbuf.g_plane[0].u_ring.free_r
connect -set i_state_ring_free[23:12] u_pbuf.g_plane[1].u_ring.free_r
connect -set i_state_ring_free[35:24] u_pbuf.g_plane[2].u_ring.free_r
connect -set i_state_ring_free[47:36] u_pbuf.g_plane[3].u_ring.free_r
connect -set i_state_ring_free[59:48] u_pbuf.g_plane[4].u_ring.free_r
connect -set i_state_ring_free[71:60] u_pbuf.g_plane[5].u_ring.free_r
connect -set i_state_write_addr u_pbuf.write_addr
connect -set i_state_publish u_pbuf.publish
connect -set i_state_release u_pbuf.release_words
connect -set i_state_count u_pbuf.u_stage.count_r
connect -set i_state_meta u_pbuf.u_stage.meta_r
connect -set i_state_data u_pbuf.u_stage.data_r
connect -set i_state_take u_pbuf.stage_take
connect -set i_state_wslot u_pbuf.wslot_r
connect -set i_state_rr u_pbuf.rr_r
connect -set i_state_cmd_write u_pbuf.cmd_write_r
connect -set i_state_cmd_wvalid u_pbuf.cmd_wvalid_r
connect -set i_state_cmd_wplane u_pbuf.cmd_wplane_r
connect -set i_state_cmd_row u_pbuf.cmd_row_r
connect -set i_state_cmd_wdata u_pbuf.cmd_wdata_r
connect -set i_state_cmd_wpublish u_pbuf.cmd_wpublish_r
connect -set i_state_cmd_wburst u_pbuf.cmd_wburst_r
connect -set i_state_cmd_read u_pbuf.cmd_read_r
connect -set i_state_cmd_rplane u_pbuf.cmd_rplane_r
connect -set i_state_cmd_rwords u_pbuf.cmd_rwords_r
connect -set i_state_write_live u_pbuf.write_live
connect -set i_state_pass_rotated[0] u_pbuf.g_plane[0].u_pass.rotated_r
connect -set i_state_pass_rotated[1] u_pbuf.g_plane[1].u_pass.rotated_r
connect -set i_state_pass_rotated[2] u_pbuf.g_plane[2].u_pass.rotated_r
connect -set i_state_pass_rotated[3] u_pbuf.g_plane[3].u_pass.rotated_r
connect -set i_state_pass_rotated[4] u_pbuf.g_plane[4].u_pass.rotated_r
connect -set i_state_pass_rotated[5] u_pbuf.g_plane[5].u_pass.rotated_r
connect -set i_state_pass_state[2:0] u_pbuf.g_plane[0].u_pass.state_r
connect -set i_state_pass_state[5:3] u_pbuf.g_plane[1].u_pass.state_r
connect -set i_state_pass_state[8:6] u_pbuf.g_plane[2].u_pass.state_r
connect -set i_state_pass_state[11:9] u_pbuf.g_plane[3].u_pass.state_r
connect -set i_state_pass_state[14:12] u_pbuf.g_plane[4].u_pass.state_r
connect -set i_state_pass_state[17:15] u_pbuf.g_plane[5].u_pass.state_r
connect -set i_state_pass_release[2:0] u_pbuf.g_plane[0].u_pass.release_r
connect -set i_state_pass_release[5:3] u_pbuf.g_plane[1].u_pass.release_r
connect -set i_state_pass_release[8:6] u_pbuf.g_plane[2].u_pass.release_r
connect -set i_state_pass_release[11:9] u_pbuf.g_plane[3].u_pass.release_r
connect -set i_state_pass_release[14:12] u_pbuf.g_plane[4].u_pass.release_r
connect -set i_state_pass_release[17:15] u_pbuf.g_plane[5].u_pass.release_r
connect -set i_state_pass_need[11:0] u_pbuf.g_plane[0].u_pass.need_r
connect -set i_state_pass_need[23:12] u_pbuf.g_plane[1].u_pass.need_r
connect -set i_state_pass_need[35:24] u_pbuf.g_plane[2].u_pass.need_r
connect -set i_state_pass_need[47:36] u_pbuf.g_plane[3].u_pass.need_r
connect -set i_state_pass_need[59:48] u_pbuf.g_plane[4].u_pass.need_r
connect -set i_state_pass_need[71:60] u_pbuf.g_plane[5].u_pass.need_r
connect -set i_state_pass_ready[0] u_pbuf.g_plane[0].u_pass.tile_ready_r
connect -set i_state_pass_ready[1] u_pbuf.g_plane[1].u_pass.tile_ready_r
connect -set i_state_pass_ready[2] u_pbuf.g_plane[2].u_pass.tile_ready_r
connect -set i_state_pass_ready[3] u_pbuf.g_plane[3].u_pass.tile_ready_r
connect -set i_state_pass_ready[4] u_pbuf.g_plane[4].u_pass.tile_ready_r
connect -set i_state_pass_ready[5] u_pbuf.g_plane[5].u_pass.tile_ready_r
connect -set i_state_pass_acted[0] u_pbuf.g_plane[0].u_pass.acted_r
connect -set i_state_pass_acted[1] u_pbuf.g_plane[1].u_pass.acted_r
connect -set i_state_pass_acted[2] u_pbuf.g_plane[2].u_pass.acted_r
connect -set i_state_pass_acted[3] u_pbuf.g_plane[3].u_pass.acted_r
connect -set i_state_pass_acted[4] u_pbuf.g_plane[4].u_pass.acted_r
connect -set i_state_pass_acted[5] u_pbuf.g_plane[5].u_pass.acted_r
connect -set i_state_pass_last[0] u_pbuf.g_plane[0].u_pass.last_r
connect -set i_state_pass_last[1] u_pbuf.g_plane[1].u_pass.last_r
connect -set i_state_pass_last[2] u_pbuf.g_plane[2].u_pass.last_r
connect -set i_state_pass_last[3] u_pbuf.g_plane[3].u_pass.last_r
connect -set i_state_pass_last[4] u_pbuf.g_plane[4].u_pass.last_r
connect -set i_state_pass_last[5] u_pbuf.g_plane[5].u_pass.last_r
connect -set i_state_cmd_rrelease u_pbuf.cmd_rrelease_r
prep -top formal_pbuf
# The RAM model returns free read data
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_pbuf_pass.sv
../../rtl/mdp_pbuf_ring.sv
../../rtl/mdp_pbuf_stage.sv
../../rtl/mdp_pbuf_ram.sv
../../rtl/mdp_pbuf.sv
../../dv/formal/formal_ram_free.sv
../../dv/formal/formal_pbuf.sv
