+incdir+dv/model
+incdir+dv/unit/tx_build
rtl/ero_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
rtl/ero_crc_region.sv
rtl/ero_crc.sv
rtl/ero_tx_sched_list.sv
rtl/ero_tx_sched_join.sv
rtl/ero_tx_sched_sums.sv
rtl/ero_tx_sched_decide.sv
rtl/ero_tx_sched_events.sv
rtl/ero_tx_sched_flags.sv
rtl/ero_tx_sched.sv
rtl/ero_tx_intake.sv
rtl/ero_tx_build_queue.sv
rtl/ero_tx_build_piece.sv
rtl/ero_tx_build_plan.sv
rtl/ero_tx_build_jobs.sv
rtl/ero_tx_build_read.sv
rtl/ero_tx_build_emit.sv
rtl/ero_tx_build_out.sv
rtl/ero_tx_build_fence.sv
rtl/ero_tx_build.sv
rtl/ero_ntc_merge.sv
dv/model/ero_model_pkg.sv
dv/unit/tx_build/tb_ero_tx_build.sv
