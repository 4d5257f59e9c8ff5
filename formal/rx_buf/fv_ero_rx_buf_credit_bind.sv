// Credit checks bound into every receive credit engine.
// The proof counts in 16 bits, which its depth never fills, to keep the solver's work small.
bind ero_rx_buf_credit fv_ero_rx_buf_credit_check #(
    .CONNS      (CONNS),
    .RXBUF_BYTES(RXBUF_BYTES),
`ifdef FORMAL
    .GHOST_W    (16)
`else
    .GHOST_W    (32)
`endif
) u_credit_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg_valid(i_cfg_valid),
    .i_cfg(i_cfg),
    .i_chunk_event_valid(i_chunk_event_valid),
    .i_chunk_event_conn(i_chunk_event_conn),
    .i_chunk_event_arrived(i_chunk_event_arrived),
    .i_chunk_event_freed(i_chunk_event_freed),
    .i_chunk_event_retired(i_chunk_event_retired),
    .i_chunk_event_close(i_chunk_event_close),
    .i_chunk_event_fence(i_chunk_event_fence),
    .i_chunk_event_released(i_chunk_event_released),
    .i_chunk_event_position(i_chunk_event_position),
    .i_drain_event_valid(i_drain_event_valid),
    .i_drain_event_conn(i_drain_event_conn),
    .i_drain_event_cells(i_drain_event_cells),
    .i_drain_event_flush(i_drain_event_flush),
    .o_rxcr_valid(o_rxcr_valid),
    .i_rxcr_ready(i_rxcr_ready),
    .o_rxcr(o_rxcr),
    .i_write_valid(s5_part.valid),
    .i_write_conn(s5_part.conn),
    .i_write_reserved(s5_reserved),
    .i_write_share(s5_share),
    .i_write_guar(s5_part.guar),
    .i_write_cap(s5_part.cap),
    .i_write_enable(s5_part.enable),
    .i_write_closed(s5_part.closed),
    .i_write_fenced(s5_part.fenced),
    .i_grant_valid(s5_part.valid && grant_bytes != '0),
    .i_grant_conn(s5_part.conn),
    .i_pool(pool_r),
    .i_rise_valid(msg_push && s5_all_arrived_new && !s5_all_arrived_old),
    .i_rise_conn(s5_part.conn),
    .i_rise_end(msg_push_data[POS_W-1:0]),
    .i_close_valid(s2_event.valid && s2_event.close),
    .i_close_conn(s2_event.conn),
    .i_settled             (!u_admit.cfg_valid && !u_admit.chunk_valid && !u_admit.drain_valid &&
                            !admit_valid && busy_valid == '0 && !s5_part.valid),
    .i_idle                (!u_admit.cfg_valid && !u_admit.chunk_valid && !u_admit.drain_valid &&
                            !admit_valid && busy_valid == '0 && !s5_part.valid &&
                            grant_count == '0 && !u_grants.in_valid_r)
);
