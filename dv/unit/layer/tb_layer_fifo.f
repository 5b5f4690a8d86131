-y rtl
+libext+.sv
rtl/mdp_pkg.sv
dv/unit/layer/tb_layer_pkg.sv
dv/unit/layer/tb_layer_fifo.sv
