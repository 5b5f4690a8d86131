rtl/mdp_pkg.sv
rtl/mdp_regs_pkg.sv
rtl/mdp_regs_mul.sv
rtl/mdp_regs_check_rot.sv
rtl/mdp_regs_check_fetch.sv
rtl/mdp_regs_check_layer.sv
rtl/mdp_regs_check_out.sv
rtl/mdp_regs_check_wb.sv
rtl/mdp_regs_check.sv
rtl/mdp_regs_table.sv
rtl/mdp_regs_scoef.sv
rtl/mdp_regs_apb.sv
rtl/mdp_regs_bank.sv
rtl/mdp_regs_status.sv
rtl/mdp_regs_commit.sv
rtl/mdp_regs.sv
rtl/mdp_sync.sv
rtl/mdp_reset_sync.sv
rtl/mdp_pulse_sync.sv
rtl/mdp_word_sync.sv
rtl/mdp_fifo.sv
rtl/mdp_afifo.sv
rtl/mdp_ram_1p.sv
rtl/mdp_ram_1r1w.sv
rtl/mdp_unpack_rgb.sv
rtl/mdp_unpack_align.sv
rtl/mdp_unpack_frame.sv
rtl/mdp_csc_upsample.sv
rtl/mdp_unpack.sv
rtl/mdp_scale_clamp.sv
rtl/mdp_scale_fir.sv
rtl/mdp_scale_vert.sv
rtl/mdp_scale_horiz.sv
rtl/mdp_scale.sv
rtl/mdp_layer_fifo.sv
rtl/mdp_layer_out.sv
rtl/mdp_layer_gearbox.sv
rtl/mdp_csc.sv
rtl/mdp_layer.sv
rtl/mdp_wb_pkg.sv
rtl/mdp_wb_ctrl.sv
rtl/mdp_wb_source.sv
rtl/mdp_wb_crop.sv
rtl/mdp_wb_widen.sv
rtl/mdp_wb_down.sv
rtl/mdp_wb_pack.sv
rtl/mdp_wb_fifo.sv
rtl/mdp_wb_axi.sv
rtl/mdp_wb.sv
rtl/mdp_blend_walk.sv
rtl/mdp_blend_source.sv
rtl/mdp_blend_stage.sv
rtl/mdp_blend.sv
rtl/mdp_post_matrix.sv
rtl/mdp_post_gamma.sv
rtl/mdp_post.sv
rtl/mdp_vp_timing.sv
rtl/mdp_vp_output.sv
rtl/mdp_vp_writer.sv
rtl/mdp_vp.sv
rtl/mdp_mon_crc.sv
rtl/mdp_mon.sv
rtl/mdp_mon_starve.sv
rtl/mdp_fetch_agen.sv
rtl/mdp_fetch_ret.sv
rtl/mdp_pbuf_ram.sv
rtl/mdp_pbuf_pass.sv
rtl/mdp_pbuf_ring.sv
rtl/mdp_pbuf_stage.sv
rtl/mdp_fetch.sv
rtl/mdp_pbuf.sv
rtl/mdp_top.sv
