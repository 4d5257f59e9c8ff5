+define+ERO_NETLIST
rtl/ero_pkg.sv
rtl/ero_rx_ingress_pkg.sv
rtl/ero_rx_parse_pkg.sv
rtl/ero_place_pkg.sv
rtl/ero_ctl_pkg.sv
dv/macros/asap7_macros.sv
-f dv/tb/tb_top_env.f
