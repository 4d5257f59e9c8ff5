rtl/ero_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_1r1w.sv
rtl/ero_crc_region.sv
rtl/ero_crc.sv
dv/unit/crc/tb_ero_crc_pkg.sv
dv/unit/crc/tb_ero_crc.sv
