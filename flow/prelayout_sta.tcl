# Pre-layout timing of the synthesized netlist at every corner, run by the flow's `run`
# target. Resets are unbuffered before placement (rst_n fans out to every flop with no tree
# yet), so paths from rst_n are left to the layout's timing; every other path is reported.
# Writes prelayout_sta.rpt (worst slack per corner) and the path reports beside it.
source $::env(SCRIPTS_DIR)/load.tcl

# find_timing_paths returns the worst path of each path group (one group per clock), so the
# figure is the least slack over all of them: a block with two clocks reports its worse one.
proc worst_slack {paths} {
  set worst [sta::time_sta_ui [[lindex $paths 0] slack]]
  foreach path $paths {
    set slack [sta::time_sta_ui [$path slack]]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
load_design 1_synth.odb 1_synth.sdc

set data_starts [all_registers -clock_pins]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_starts $port
  }
}
set summary [open $::env(REPORTS_DIR)/prelayout_sta.rpt w]
# Ports without a delay and unclocked or unconstrained end points must be empty lists.
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock > $::env(REPORTS_DIR)/prelayout_check_setup.rpt
foreach corner_name $::env(CORNERS) {
  set paths [find_timing_paths -path_delay max -corner $corner_name -from $data_starts \
               -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    error "no constrained path at corner $corner_name"
  }
  puts $summary "setup_slack $corner_name [format %.3f [worst_slack $paths]]"
  report_checks -path_delay max -corner $corner_name -from $data_starts \
    -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 \
    > $::env(REPORTS_DIR)/prelayout_paths_$corner_name.rpt
  report_checks -path_delay max -corner $corner_name -from $data_starts \
    -group_path_count 2000 -endpoint_path_count 1 -format end -digits 3 \
    > $::env(REPORTS_DIR)/prelayout_endpoints_$corner_name.rpt
}

# The same after fanout and slew buffering only (no placement, so still no wire delay): the
# raw figure is dominated by enables of a few hundred loads that placement buffers anyway.
# The buffered netlist is not written back.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
foreach corner_name $::env(CORNERS) {
  set paths [find_timing_paths -path_delay max -corner $corner_name -from $data_starts \
               -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    error "no constrained path at corner $corner_name after buffering"
  }
  puts $summary "setup_slack_buffered $corner_name [format %.3f [worst_slack $paths]]"
  report_checks -path_delay max -corner $corner_name -from $data_starts \
    -group_path_count 2000 -endpoint_path_count 1 -fields {fanout} -digits 3 \
    > $::env(REPORTS_DIR)/prelayout_buffered_paths_$corner_name.rpt
}
close $summary
