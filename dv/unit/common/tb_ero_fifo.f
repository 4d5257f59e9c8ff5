rtl/ero_ram_hold.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
dv/unit/common/tb_ero_clock_reset.sv
dv/unit/common/tb_ero_fifo_checker.sv
dv/unit/common/tb_ero_fifo.sv
