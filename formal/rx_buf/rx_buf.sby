[tasks]
safe
credit
traffic
reach

[options]
safe: mode prove
safe: depth 4
credit: mode bmc
credit: depth 18
traffic: mode bmc
traffic: depth 34
reach: mode cover
reach: depth 37
reach: skip 26

[engines]
safe: smtbmc yices
credit: abc bmc3
traffic: abc bmc3
reach: smtbmc boolector

[script]
credit: read_slang -D FORMAL -f files.f --top fv_ero_rx_buf_credit
safe: read_slang -D FORMAL -f files.f --top fv_ero_rx_buf_credit
traffic: read_slang -D FORMAL -D FV_OPENING -f files.f --top fv_ero_rx_buf_credit
reach: read_slang -D FORMAL -D FV_OPENING -D FV_COVER -f files.f --top fv_ero_rx_buf_credit
prep -top fv_ero_rx_buf_credit
safe: chformal -assert -remove c:*a_conservation c:*a_unused_kept c:*a_empty_after_fence_and_close c:*a_pool_holds_rest c:*a_allocation_fits c:*a_within_cap c:*a_flags_follow c:*a_nothing_after_stop c:*a_kept_is_retired c:*a_none_while_shut c:*a_only_kept_after_close c:*a_rise_end
~safe: chformal -assert -remove c:*a_pool_not_overdrawn c:*a_grant_only_active

[files]
files.f
../../rtl/ero_pkg.sv
../../rtl/ero_ram_hold.sv
../../rtl/ero_ram_1r1w.sv
../../rtl/ero_fifo.sv
../../rtl/ero_fifo_ram.sv
../../rtl/ero_rx_buf_merge_fifo.sv
../../rtl/ero_rx_buf_grants.sv
../../rtl/ero_rx_buf_admit.sv
../../rtl/ero_rx_buf_credit.sv
fv_ero_rx_buf_credit_check.sv
fv_ero_rx_buf_credit_bind.sv
fv_ero_rx_buf_credit.sv
