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

# Receive targets, boundaries and connection switches, and the request pool under floods
TESTS += top_rx_rate_full:tb_top:dv/tb/tb_top_full.f:1:+test=rx_rate
TESTS += top_rx_resp_rate_full:tb_top:dv/tb/tb_top_full.f:1:+test=rx_resp_rate
TESTS += top_host_stall_full:tb_top:dv/tb/tb_top_full.f:1:+test=host_stall
TESTS += top_wr_flood:tb_top:dv/tb/tb_top_small.f:1:+test=wr_flood
TESTS += top_pool_windowless_full:tb_top:dv/tb/tb_top_full.f:1:+test=pool_windowless
TESTS += top_boundaries:tb_top:dv/tb/tb_top_small.f:1,2:+test=boundaries,random-start=ero_top
TESTS += top_boundaries_full:tb_top:dv/tb/tb_top_full.f:1:+test=boundaries
