ero_pkg.sv
ero_ram_hold.sv
ero_ram_1r1w.sv
ero_fifo.sv
ero_tx_sched_list.sv
ero_tx_sched_join.sv
ero_tx_sched_sums.sv
ero_tx_sched_decide.sv
ero_tx_sched_events.sv
ero_tx_sched_flags.sv
ero_tx_sched.sv
fv_ero_tx_sched.sv
