-f dv/unit/rx_buf/tb_ero_rx_buf_small.f
formal/rx_buf/fv_ero_rx_buf_credit_check.sv
formal/rx_buf/fv_ero_rx_buf_credit_bind.sv
