ero_pkg.sv
ero_ram_hold.sv
ero_ram_1r1w.sv
ero_fifo.sv
ero_fifo_ram.sv
ero_rx_buf_merge_fifo.sv
ero_rx_buf_grants.sv
ero_rx_buf_admit.sv
ero_rx_buf_credit.sv
fv_ero_rx_buf_credit_check.sv
fv_ero_rx_buf_credit_bind.sv
fv_ero_rx_buf_credit.sv
