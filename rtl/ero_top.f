rtl/ero_pkg.sv
rtl/ero_rx_ingress_pkg.sv
rtl/ero_rx_parse_pkg.sv
rtl/ero_place_pkg.sv
rtl/ero_ram_hold.sv
rtl/ero_ram_sp.sv
rtl/ero_ram_1r1w.sv
rtl/ero_fifo.sv
rtl/ero_fifo_ram.sv
rtl/ero_rr_pick.sv
rtl/ero_crc_region.sv
rtl/ero_crc.sv
rtl/ero_tx_sched_list.sv
rtl/ero_tx_sched_join.sv
rtl/ero_tx_sched_sums.sv
rtl/ero_tx_sched_decide.sv
rtl/ero_tx_sched_events.sv
rtl/ero_tx_sched_flags.sv
rtl/ero_tx_sched.sv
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
rtl/ero_rx_ingress_scan.sv
rtl/ero_rx_ingress_slice.sv
rtl/ero_rx_ingress_piece.sv
rtl/ero_rx_ingress_build.sv
rtl/ero_rx_ingress_state.sv
rtl/ero_rx_ingress.sv
rtl/ero_rx_parse_in.sv
rtl/ero_rx_parse_hdr.sv
rtl/ero_rx_parse_acct.sv
rtl/ero_rx_parse_window.sv
rtl/ero_rx_parse_pack.sv
rtl/ero_rx_parse_hold.sv
rtl/ero_rx_parse_err.sv
rtl/ero_rx_parse.sv
rtl/ero_place_pick.sv
rtl/ero_place_ids.sv
rtl/ero_place_advance.sv
rtl/ero_place_issue.sv
rtl/ero_place_plan.sv
rtl/ero_place_unpack.sv
rtl/ero_place_ctx.sv
rtl/ero_place_ext.sv
rtl/ero_place_wr.sv
rtl/ero_place_hold.sv
rtl/ero_place_cap.sv
rtl/ero_place_fence.sv
rtl/ero_place.sv
rtl/ero_ctl_pkg.sv
rtl/ero_ctl_log.sv
rtl/ero_ctl_exq.sv
rtl/ero_ctl_fence.sv
rtl/ero_ctl_count.sv
rtl/ero_ctl_mode.sv
rtl/ero_ctl.sv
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
rtl/ero_axi_rd_mux.sv
rtl/ero_ntc_merge.sv
rtl/ero_cap_arb.sv
rtl/ero_top.sv
