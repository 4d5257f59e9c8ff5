rtl/ero_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
rtl/ero_rx_buf_write.sv
dv/unit/rx_buf/tb_ero_rx_buf_write.sv
