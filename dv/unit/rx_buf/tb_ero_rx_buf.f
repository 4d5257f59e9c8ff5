rtl/ero_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
rtl/ero_rx_buf_merge_fifo.sv
rtl/ero_rx_buf_grants.sv
rtl/ero_rx_buf_admit.sv
rtl/ero_rx_buf_credit.sv
rtl/ero_rx_buf_ready.sv
rtl/ero_rx_buf_store.sv
rtl/ero_rx_buf_write.sv
rtl/ero_rx_buf_align.sv
rtl/ero_rx_buf_request.sv
rtl/ero_rx_buf_load.sv
rtl/ero_rx_buf_walker.sv
rtl/ero_rx_buf_heads.sv
rtl/ero_rx_buf_rewind.sv
rtl/ero_rx_buf_flush.sv
rtl/ero_rx_buf_drain.sv
rtl/ero_rx_buf.sv
+incdir+dv/model
dv/model/ero_model_pkg.sv
dv/unit/rx_buf/tb_ero_rx_buf_pkg.sv
dv/unit/rx_buf/tb_ero_rx_buf.sv
