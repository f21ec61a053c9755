foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set arg([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top files params libs macro_libs dont_use sdc out threads} {
  if {![info exists arg($key)]} {
    error "synth.tcl: missing $key="
  }
}
set out $arg(out)

# standard cells first, since the first library sets the time unit
foreach lib [concat $arg(libs) $arg(macro_libs)] {
  read_liberty $lib
}
set_dont_use $arg(dont_use)
set_thread_count $arg(threads)

# registers keep the polarity of the RTL for the equivalence check. Registers without a reset keep an
# unknown power-up value, because a constant chosen for one shows at an output or a macro pin before the
# register first loads, and the check from reset then finds the netlist unequal to the RTL.
set_design_rules -same_polarity -keep_power_up 1
set_reset_inputs rst_n

set rtl_options [list -top $arg(top)]
foreach param $arg(params) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$arg(files)

# keep=MODULES holds each named module apart with the ports of its text, so that it can be laid out alone
if {[info exists arg(keep)] && $arg(keep) ne ""} {
  set_keep_hierarchy -ports {*}$arg(keep)
}
read_sdc $arg(sdc)

# stages=DIR keeps the inner stages that guide the equivalence check
if {[info exists arg(stages)]} {
  synthesize -effort medium -stages $arg(stages)
} else {
  synthesize -effort medium
}

# the estimate buffers wide nets as layout will; report_checks leaves them unbuffered
report_estimate -path_count 4 > $out/worst_paths.txt
report_checks -path_count 20 > $out/unbuffered_paths.txt
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cell_usage.txt
report_memories > $out/memories.txt
report_check_types -max_slew -max_capacitance -max_fanout > $out/design_rules.txt
write_netlist $out/$arg(top).v
