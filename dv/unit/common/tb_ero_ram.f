rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
dv/unit/common/tb_ero_clock_reset.sv
dv/unit/common/tb_ero_ram_checker.sv
dv/unit/common/tb_ero_ram.sv
