rtl/mdp_pkg.sv
rtl/mdp_fifo.sv
rtl/mdp_ram_1p.sv
rtl/mdp_fetch_agen.sv
rtl/mdp_fetch_ret.sv
rtl/mdp_fetch.sv
rtl/mdp_pbuf_pass.sv
rtl/mdp_pbuf_ring.sv
rtl/mdp_pbuf_stage.sv
rtl/mdp_pbuf_ram.sv
rtl/mdp_pbuf.sv
rtl/mdp_mon_starve.sv
dv/unit/memory/tb_memory.sv
dv/unit/memory/tb_stage_probe.sv
dv/unit/memory/tb_pbuf_check.sv
dv/unit/memory/tb_pass_check.sv
