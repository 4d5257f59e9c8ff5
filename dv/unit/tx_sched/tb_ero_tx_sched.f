rtl/ero_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_tx_sched_list.sv
rtl/ero_tx_sched_join.sv
rtl/ero_tx_sched_sums.sv
rtl/ero_tx_sched_decide.sv
rtl/ero_tx_sched_events.sv
rtl/ero_tx_sched_flags.sv
rtl/ero_tx_sched.sv
dv/unit/tx_sched/tb_ero_tx_sched_pkg.sv
dv/unit/tx_sched/tb_ero_tx_sched.sv
