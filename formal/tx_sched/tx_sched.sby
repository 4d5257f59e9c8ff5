[tasks]
lost
overdraw
progress
fence
reach
reach_fence

[options]
lost: mode prove
lost: depth 4
overdraw: mode bmc
overdraw: depth 16
progress: mode bmc
progress: depth 30
fence: mode bmc
fence: depth 20
reach: mode cover
reach: depth 24
reach_fence: mode cover
reach_fence: depth 16

[engines]
lost: smtbmc bitwuzla
overdraw: smtbmc bitwuzla
progress: abc bmc3
fence: smtbmc bitwuzla
reach: smtbmc bitwuzla
reach_fence: smtbmc bitwuzla

[script]
lost: read_slang -D FORMAL -D FV_LOST -f files.f --top fv_ero_tx_sched
overdraw: read_slang -D FORMAL -D FV_OVERDRAW -f files.f --top fv_ero_tx_sched
progress: read_slang -D FORMAL -D FV_PROGRESS -f files.f --top fv_ero_tx_sched
fence: read_slang -D FORMAL -D FV_FENCE -f files.f --top fv_ero_tx_sched
reach: read_slang -D FORMAL -D FV_COVER -f files.f --top fv_ero_tx_sched
reach_fence: read_slang -D FORMAL -D FV_FENCE_COVER -f files.f --top fv_ero_tx_sched
prep -top fv_ero_tx_sched

[files]
files.f
../../rtl/ero_pkg.sv
../../rtl/ero_ram_hold.sv
../../rtl/ero_ram_1r1w.sv
../../rtl/ero_fifo.sv
../../rtl/ero_tx_sched_list.sv
../../rtl/ero_tx_sched_join.sv
../../rtl/ero_tx_sched_sums.sv
../../rtl/ero_tx_sched_decide.sv
../../rtl/ero_tx_sched_events.sv
../../rtl/ero_tx_sched_flags.sv
../../rtl/ero_tx_sched.sv
fv_ero_tx_sched.sv
