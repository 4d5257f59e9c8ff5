+incdir+dv/model
rtl/ero_pkg.sv
rtl/ero_rx_ingress_pkg.sv
rtl/ero_fifo.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_rr_pick.sv
rtl/ero_rx_ingress_scan.sv
rtl/ero_rx_ingress_slice.sv
rtl/ero_rx_ingress_piece.sv
rtl/ero_rx_ingress_build.sv
rtl/ero_rx_ingress_state.sv
rtl/ero_rx_ingress.sv
dv/model/ero_model_pkg.sv
dv/unit/rx_ingress/tb_ero_rx_ingress_pkg.sv
dv/unit/rx_ingress/tb_ero_rx_ingress.sv
dv/unit/rx_ingress/tb_ero_rx_ingress_small.sv
