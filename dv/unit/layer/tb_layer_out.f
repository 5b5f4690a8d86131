-y rtl
+libext+.sv
rtl/mdp_pkg.sv
dv/unit/layer/tb_layer_pkg.sv
dv/unit/layer/tb_layer_sink.sv
dv/unit/layer/tb_layer_out.sv
