[gold]
read_slang -D SYNTHESIS gold/ero_pkg.sv gold/ero_place_pkg.sv gold/ero_place_plan.sv -y gold --top ero_place_plan
prep -top ero_place_plan
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS gate/rtl/ero_pkg.sv gate/rtl/ero_place_pkg.sv gate/rtl/ero_place_plan.sv -y gate/rtl --top ero_place_plan
prep -top ero_place_plan
memory_map
opt_clean

# The planted d2_fetch_wait is read only together with !d2_drop, so it and the two signals that
# make d2_drop are no match points and their readers are compared instead.
[match *]
gold-nomatch d2_fetch_wait,d2_drop,d2_out_of_buffer
gate-nomatch d2_fetch_wait,d2_drop,d2_out_of_buffer

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
