+incdir+dv/tb
+incdir+dv/model
dv/model/ero_model_pkg.sv
dv/tb/ero_stream_if.sv
dv/tb/ero_flow_if.sv
dv/tb/ero_axi_if.sv
dv/tb/ero_axil_if.sv
dv/tb/ero_bfm_pkg.sv
dv/tb/ero_env_pkg.sv
dv/tb/tb_top.sv
