proc setting {name} {
  if {![info exists ::env($name)]} {
    error "synthesis setting $name is not given"
  }
  return $::env($name)
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

# LIBRARIES
# The cells come first, because the first library sets the units (ps, fF).
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]
foreach lef [setting SYNTH_LEFS] {
  read_lef $lef
}
set_thread_count [setting SYNTH_THREADS]

# SOURCES
set options [list -top $top -ignore_assertions -library_dir [setting SYNTH_LIBRARY_DIR]]
foreach define [setting SYNTH_DEFINES] {
  lappend options -define $define
}
foreach parameter [setting SYNTH_PARAMS] {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}[setting SYNTH_SOURCES]

# Units named here keep their borders, so cells and area are reported for each.
set kept {}
foreach module [setting SYNTH_KEEP] {
  if {$module ne $top} {
    lappend kept $module
  }
}
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}

# Nets to many register and macro data pins get their buffers now rather than in placement, so
# the netlist's own timing report can be read beside the estimate.
set_layout_estimate -figures {pin_trees 4}

read_sdc [setting SYNTH_SDC]

# Inner stages for eqcheck, when asked. They leave the netlist as it is. An old folder goes first,
# so that no stage of an earlier run is left among them.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file delete -force $::env(SYNTH_STAGES)
  lappend stage_options -stages $::env(SYNTH_STAGES)
}

# Build for speed. At the default balance gatesyn spends the time that the estimate of the layout
# does not need on area (FLOW-041), and the netlist as it stands, whose wide selects it leaves for
# placement to buffer, then misses the clock by 40 to 180 ps in the larger units from one seed to
# the next. For speed it finds a period of its own (FLOW-040 then gives it), for 1% more area on
# ingress. That period is one for the whole engine, so a unit that misses the clock sets it for all.
synthesize -goal speed {*}$stage_options

# REPORTS
report_results > $out/results.txt
report_checks -path_count 10 -format end > $out/paths.txt
report_checks -path_count 10 > $out/paths_full.txt
report_checks -path_count 10000000 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_self_check > $out/self_check.txt

# Paths from the reset input on their own, so the summary can name their worst slack. A module
# without the input says so in the file.
set reset_input [get_ports -quiet i_rst_n]
if {[llength $reset_input] > 0} {
  report_checks -from $reset_input -path_count 10 -format end > $out/reset_paths.txt
  report_checks -from $reset_input > $out/reset_path_full.txt
} else {
  set reset_file [open $out/reset_paths.txt w]
  puts $reset_file "no reset input"
  close $reset_file
}
write_netlist $out/$top.v
