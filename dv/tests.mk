# Tests run by make test, each in the simulator and in Verilator: name:top:file list:seeds, then
# optionally a comma-separated list of plusargs (+test=c2h) and random-start=MODULE, which adds a
# run in the simulator from a random two-state start of MODULE with the first seed. Every test and
# seed of one top and file list runs against one build.
TESTS += ram:tb_ero_ram:dv/unit/common/tb_ero_ram.f:1,2
TESTS += fifo:tb_ero_fifo:dv/unit/common/tb_ero_fifo.f:1,2,3
TESTS += fifo_ram:tb_ero_fifo_ram:dv/unit/common/tb_ero_fifo_ram.f:1,2
TESTS += rr_pick:tb_ero_rr_pick:dv/unit/common/tb_ero_rr_pick.f:1,2
TESTS += crc:tb_ero_crc:dv/unit/crc/tb_ero_crc.f:1,2:random-start=ero_crc
TESTS += crc_small:tb_ero_crc:dv/unit/crc/tb_ero_crc_small.f:1,2
TESTS += ram_macros:tb_ero_ram:dv/unit/common/tb_ero_ram_macros.f:1
TESTS += model_selftest:tb_model_selftest:dv/tb/tb_model_selftest.f:1,2
TESTS += top_regs:tb_top:dv/tb/tb_top_small.f:1:+test=regs,random-start=ero_top
TESTS += top_regs_full:tb_top:dv/tb/tb_top_full.f:1:+test=regs,random-start=ero_top
TESTS += top_c2h:tb_top:dv/tb/tb_top_small.f:1:+test=c2h,random-start=ero_top
TESTS += top_c2h_full:tb_top:dv/tb/tb_top_full.f:1:+test=c2h,random-start=ero_top
TESTS += top_cqe:tb_top:dv/tb/tb_top_small.f:1:+test=cqe,random-start=ero_top
TESTS += top_target:tb_top:dv/tb/tb_top_small.f:1:+test=target,random-start=ero_top
TESTS += top_target_full:tb_top:dv/tb/tb_top_full.f:1:+test=target,random-start=ero_top
TESTS += top_ddgst:tb_top:dv/tb/tb_top_small.f:1:+test=ddgst,random-start=ero_top
TESTS += top_small_g:tb_top:dv/tb/tb_top_small.f:1:+test=small_g,random-start=ero_top
TESTS += top_retry:tb_top:dv/tb/tb_top_small.f:1:+test=retry,random-start=ero_top
TESTS += top_split:tb_top:dv/tb/tb_top_small.f:1:+test=split,random-start=ero_top
TESTS += top_plen0:tb_top:dv/tb/tb_top_small.f:1:+test=plen0,random-start=ero_top
TESTS += top_random:tb_top:dv/tb/tb_top_small.f:1,2:+test=random,random-start=ero_top
TESTS += top_random_full:tb_top:dv/tb/tb_top_full.f:1:+test=random,random-start=ero_top
# The same traffic on RAMs tiled from the ASAP7 macros, whose models keep no read data beyond the
# cycle after a read
TESTS += top_random_macros:tb_top:dv/tb/tb_top_small_macros.f:1:+test=random,random-start=ero_top
TESTS += top_tx_pdus_macros:tb_top:dv/tb/tb_top_small_macros.f:1:+test=tx_pdus
TESTS += top_reset:tb_top:dv/tb/tb_top_small.f:1:+test=reset,random-start=ero_top
TESTS += top_latency:tb_top:dv/tb/tb_top_small.f:1:+test=latency,random-start=ero_top
TESTS += top_latency_full:tb_top:dv/tb/tb_top_full.f:1:+test=latency,random-start=ero_top
TESTS += top_hold:tb_top:dv/tb/tb_top_small.f:1:+test=hold,random-start=ero_top
TESTS += top_ctx_close:tb_top:dv/tb/tb_top_small.f:1:+test=ctx_close,random-start=ero_top
TESTS += top_fetch:tb_top:dv/tb/tb_top_small.f:1:+test=fetch,random-start=ero_top
TESTS += top_slices:tb_top:dv/tb/tb_top_small.f:1:+test=slices,random-start=ero_top
TESTS += top_foreign:tb_top:dv/tb/tb_top_small.f:1:+test=foreign,random-start=ero_top
TESTS += tx_sched:tb_ero_tx_sched:dv/unit/tx_sched/tb_ero_tx_sched.f:1,2
TESTS += tx_sched_small:tb_ero_tx_sched:dv/unit/tx_sched/tb_ero_tx_sched_small.f:1,2,3
TESTS += rx_buf:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf.f:1,2:random-start=ero_rx_buf
TESTS += rx_buf_small:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf_small.f:1,2,3:random-start=ero_rx_buf
TESTS += rx_buf_latency:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf.f:1,2:+latency
TESTS += rx_buf_write:tb_ero_rx_buf_write:dv/unit/rx_buf/tb_ero_rx_buf_write.f:1
TESTS += rx_buf_kept_grant:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf_small.f:1:+kept_grant
TESTS += rx_buf_arrived:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf_small.f:1,2:+arrived
# Enables in bursts at the minimum spacing while rxcr is held off and short segments flood the
# credit engine. Only the full build has enough connections to queue four list resets.
TESTS += rx_buf_reset_flood:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf_small.f:1,2:+reset_flood
TESTS += rx_buf_reset_flood_full:tb_ero_rx_buf:dv/unit/rx_buf/tb_ero_rx_buf.f:1,2:+reset_flood
# The same testbench with the credit proof's properties bound to the credit engine
TESTS += rx_buf_small_credit_check:tb_ero_rx_buf:formal/rx_buf/tb_ero_rx_buf_small_check.f:1,2
TESTS += place:tb_ero_place:dv/unit/place/tb_ero_place.f:1,2:random-start=ero_place
TESTS += place_small:tb_ero_place:dv/unit/place/tb_ero_place_small.f:1,2,3:random-start=ero_place
TESTS += rx_ingress:tb_ero_rx_ingress_small:dv/unit/rx_ingress/tb_ero_rx_ingress_small.f:1,2:random-start=ero_rx_ingress
TESTS += rx_ingress_full:tb_ero_rx_ingress:dv/unit/rx_ingress/tb_ero_rx_ingress.f:1:random-start=ero_rx_ingress
# Transmit path: PDUs built from work requests, window, reads, rate, fairness and loopback
TESTS += top_tx_checks:tb_top:dv/tb/tb_top_small.f:1:+test=tx_checks
TESTS += top_tx_pdus:tb_top:dv/tb/tb_top_small.f:1,2:+test=tx_pdus,random-start=ero_top
TESTS += top_tx_pdus_full:tb_top:dv/tb/tb_top_full.f:1:+test=tx_pdus
TESTS += top_tx_window:tb_top:dv/tb/tb_top_small.f:1:+test=tx_window
TESTS += top_tx_window_tiny:tb_top:dv/tb/tb_top_small.f:1,2:+test=tx_window,+window_tiny
TESTS += top_tx_reads:tb_top:dv/tb/tb_top_small.f:1:+test=tx_reads
TESTS += top_tx_stall:tb_top:dv/tb/tb_top_small.f:1:+test=tx_stall
TESTS += top_tx_rate:tb_top:dv/tb/tb_top_small.f:1:+test=tx_rate
TESTS += top_tx_rate_full:tb_top:dv/tb/tb_top_full.f:1:+test=tx_rate
TESTS += top_tx_fair_full:tb_top:dv/tb/tb_top_full.f:1:+test=tx_fair
TESTS += top_tx_fair_short_full:tb_top:dv/tb/tb_top_full.f:1:+test=tx_fair,+fair_short
TESTS += top_tx_loop:tb_top:dv/tb/tb_top_small.f:1,2:+test=tx_loop
TESTS += top_tx_loop_full:tb_top:dv/tb/tb_top_full.f:1:+test=tx_loop
TESTS += top_tx_modes:tb_top:dv/tb/tb_top_small.f:1,2:+test=tx_modes

# Transmit path: intake, scheduler and segment builder against the transmit model, and the two
# transmit throughput figures
TESTS += tx_build:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1,2,3:+test=random,random-start=ero_tx_build
TESTS += tx_build_small:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build_small.f:1,2:+test=random
TESTS += tx_build_rate_data:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1:+test=rate_data
TESTS += tx_build_rate_resp:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1:+test=rate_resp
TESTS += tx_build_window_tiny:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1,2:+test=window_tiny
TESTS += tx_build_fence:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1,2:+test=fence
TESTS += tx_build_fence_small:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build_small.f:1:+test=fence
TESTS += tx_build_fence_intake:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build.f:1,2:+test=fence_intake
TESTS += tx_build_fence_intake_small:tb_ero_tx_build:dv/unit/tx_build/tb_ero_tx_build_small.f:1:+test=fence_intake

# Receive targets, boundaries and connection switches, and the request pool under floods
TESTS += top_rx_rate_full:tb_top:dv/tb/tb_top_full.f:1:+test=rx_rate,+rx_rate_floor=0.5779
TESTS += top_rx_resp_rate_full:tb_top:dv/tb/tb_top_full.f:1:+test=rx_resp_rate
TESTS += top_host_stall_full:tb_top:dv/tb/tb_top_full.f:1:+test=host_stall
TESTS += top_wr_flood:tb_top:dv/tb/tb_top_small.f:1:+test=wr_flood
TESTS += top_pool_windowless_full:tb_top:dv/tb/tb_top_full.f:1:+test=pool_windowless
TESTS += top_boundaries:tb_top:dv/tb/tb_top_small.f:1,2:+test=boundaries,random-start=ero_top
TESTS += top_boundaries_full:tb_top:dv/tb/tb_top_full.f:1:+test=boundaries
TESTS += top_burst_ends_full:tb_top:dv/tb/tb_top_full.f:1,2:+test=burst_ends

# Registers, register header, resets and the exception path as firmware uses them
TESTS += top_regs_fields:tb_top:dv/tb/tb_top_small.f:1:+test=regs_fields,random-start=ero_top
TESTS += top_regs_fields_full:tb_top:dv/tb/tb_top_full.f:1:+test=regs_fields
TESTS += top_reg_header:tb_top:dv/tb/tb_top_small.f:1:+test=reg_header,+regs_table=@REGS_TABLE@,random-start=ero_top
TESTS += top_reg_header_full:tb_top:dv/tb/tb_top_full.f:1:+test=reg_header,+regs_table=@REGS_TABLE@
TESTS += top_reset_ports:tb_top:dv/tb/tb_top_small.f:1:+test=reset_ports,random-start=ero_top
TESTS += top_reset_ports_full:tb_top:dv/tb/tb_top_full.f:1:+test=reset_ports
TESTS += top_fw_bringup:tb_top:dv/tb/tb_top_small.f:1:+test=fw_bringup,random-start=ero_top
TESTS += top_icreq_burst:tb_top:dv/tb/tb_top_small.f:1:+test=icreq_burst,random-start=ero_top
TESTS += top_icreq_burst_full:tb_top:dv/tb/tb_top_full.f:1:+test=icreq_burst
TESTS += top_mode_runtime:tb_top:dv/tb/tb_top_small.f:1:+test=mode_runtime,random-start=ero_top

# Fencing and the error table: fault FIFO, CONN_STATUS, disable and fresh enable, credit and
# transmit through a fence, and errors that fail a command
TESTS += top_fence_idle:tb_top:dv/tb/tb_top_small.f:1:+test=fence_idle,random-start=ero_top
TESTS += top_fence_idle_full:tb_top:dv/tb/tb_top_full.f:1:+test=fence_idle
TESTS += top_fence_burst:tb_top:dv/tb/tb_top_small.f:1:+test=fence_burst,random-start=ero_top
TESTS += top_fence_record:tb_top:dv/tb/tb_top_small.f:1:+test=fence_record,random-start=ero_top
TESTS += top_fence_raw:tb_top:dv/tb/tb_top_small.f:1:+test=fence_raw,random-start=ero_top
TESTS += top_fence_ctx:tb_top:dv/tb/tb_top_small.f:1:+test=fence_ctx,random-start=ero_top
TESTS += top_fence_window:tb_top:dv/tb/tb_top_small.f:1:+test=fence_window,random-start=ero_top
TESTS += top_fault_hdr:tb_top:dv/tb/tb_top_small.f:1:+test=fault_hdr,random-start=ero_top
TESTS += top_fault_hdgst:tb_top:dv/tb/tb_top_small.f:1:+test=fault_hdgst,random-start=ero_top
TESTS += top_fault_foreign:tb_top:dv/tb/tb_top_small.f:1:+test=fault_foreign,random-start=ero_top
TESTS += top_err_ddgst:tb_top:dv/tb/tb_top_small.f:1:+test=err_ddgst,random-start=ero_top
TESTS += top_err_range:tb_top:dv/tb/tb_top_small.f:1:+test=err_range,random-start=ero_top
TESTS += top_err_axi_write:tb_top:dv/tb/tb_top_small.f:1:+test=err_axi_write,random-start=ero_top
TESTS += top_err_axi_read:tb_top:dv/tb/tb_top_small.f:1:+test=err_axi_read,random-start=ero_top
TESTS += top_fence_tx:tb_top:dv/tb/tb_top_small.f:1:+test=fence_tx,random-start=ero_top
TESTS += top_fence_many:tb_top:dv/tb/tb_top_small.f:1:+test=fence_many,random-start=ero_top
TESTS += top_fence_many_full:tb_top:dv/tb/tb_top_full.f:1:+test=fence_many

# Receive credit at the smallest share, data outside an R2T, an R2T ending at 2^32, a grant
# waiting on rxcr across a re-enable, and a grant kept past the close that holds back the disable
TESTS += top_credit_tail:tb_top:dv/tb/tb_top_small.f:1,2:+test=credit_tail,random-start=ero_top
TESTS += top_credit_tail_full:tb_top:dv/tb/tb_top_full.f:1:+test=credit_tail
TESTS += top_h2c_range:tb_top:dv/tb/tb_top_small.f:1,2:+test=h2c_range,random-start=ero_top
TESTS += top_r2t_wrap:tb_top:dv/tb/tb_top_small.f:1:+test=r2t_wrap,random-start=ero_top
TESTS += top_grant_reenable:tb_top:dv/tb/tb_top_small.f:1,2:+test=grant_reenable,random-start=ero_top
TESTS += top_kept_grant:tb_top:dv/tb/tb_top_small.f:1,2:+test=kept_grant,random-start=ero_top
TESTS += top_kept_grant_full:tb_top:dv/tb/tb_top_full.f:1:+test=kept_grant
# Credit that runs out inside a capsule on G of 128 to 512 with K 0, and a close that cuts such a
# capsule inside a cell behind a complete H2CData
TESTS += top_capsule_credit:tb_top:dv/tb/tb_top_small.f:1,2:+test=capsule_credit

# Capsule records across enables of other connections, the capsule descriptor on every beat, and
# the layout check of raw PDUs
TESTS += top_cap_enable_full:tb_top:dv/tb/tb_top_full.f:1:+test=cap_enable
TESTS += top_cap_descriptor:tb_top:dv/tb/tb_top_small.f:1,2:+test=cap_descriptor,random-start=ero_top
TESTS += top_raw_layout:tb_top:dv/tb/tb_top_small.f:1,2:+test=raw_layout,random-start=ero_top

# Fences that wait for tx and W held not ready for long stretches
TESTS += top_fence_drain_tx:tb_top:dv/tb/tb_top_small.f:1,2:+test=fence_drain_tx,random-start=ero_top
TESTS += top_fence_drain_write:tb_top:dv/tb/tb_top_small.f:1,2:+test=fence_drain_write,random-start=ero_top

# Writes outstanding after WR_CAP is lowered and raised in traffic, with AWREADY high and held
TESTS += top_wr_cap:tb_top:dv/tb/tb_top_small.f:1,2,9:+test=wr_cap

# A FENCE or a close of a connection right after its enable's response, while rxcr holds that
# enable in the receive buffer's full configuration queue, behind another connection's fence or
# with no other fence open. The reduced build has too few connections to fill the reset queue.
TESTS += top_commit_fence_full:tb_top:dv/tb/tb_top_full.f:1,2:+test=commit_fence
TESTS += top_commit_close_full:tb_top:dv/tb/tb_top_full.f:1,2:+test=commit_close
TESTS += top_commit_fence_alone_full:tb_top:dv/tb/tb_top_full.f:1,2:+test=commit_fence,+alone,+stream_guar=256
