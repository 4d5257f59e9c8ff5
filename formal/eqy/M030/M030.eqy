[gold]
read_slang -D SYNTHESIS -G CONNS=4 -G CONTEXTS=16 -G RXBUF_BYTES=2048 gold/ero_pkg.sv gold/ero_ctl_pkg.sv harness/fv_ero_ctl_bus.sv -y gold --top fv_ero_ctl_bus
prep -top fv_ero_ctl_bus

[gate]
read_slang -D SYNTHESIS -G CONNS=4 -G CONTEXTS=16 -G RXBUF_BYTES=2048 gate/rtl/ero_pkg.sv gate/rtl/ero_ctl_pkg.sv harness/fv_ero_ctl_bus.sv -y gate/rtl --top fv_ero_ctl_bus
prep -top fv_ero_ctl_bus

# The bus data is compared where the units take it, so the register that holds it is no match
# point, and its valid and enabling flags are proved together with their readers.
[match *]
gold-nomatch cfg,u_ctl.*cfg*,u_ctl.u_fence.i_commit_*,u_ctl.u_count.i_clear_*
gate-nomatch cfg,u_ctl.*cfg*,u_ctl.u_fence.i_commit_*,u_ctl.u_count.i_clear_*

[collect *]
join *
bind o_cfg_valid

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
