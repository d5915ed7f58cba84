# Per-corner sign-off figures of the routed design, sourced by the flow's final report
# (POST_FINAL_REPORT_TCL) once the extracted parasitics are loaded and clocks propagated.
# The flow's own reports give one worst slack over all corners; this one names each corner.
# Each figure is the worst over every path group (one group per clock and the flow's own
# groups), so a block with two clocks reports its worse one.
set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $out "design_routed [design_is_routed]"
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup max hold min} {
    set paths [find_timing_paths -path_delay $min_max -corner $corner \
                 -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      error "signoff_report.tcl: no constrained $kind path at corner $corner"
    }
    set slack {}
    foreach path $paths {
      set path_slack [sta::time_sta_ui [$path slack]]
      if {$slack eq {} || $path_slack < $slack} {
        set slack $path_slack
      }
    }
    puts $out "${kind}_slack $corner [format %.3f $slack]"
    report_checks -path_delay $min_max -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew net} -digits 3 \
      > $::env(REPORTS_DIR)/6_signoff_${kind}_${corner}.rpt
  }
}
puts $out "max_slew_violations [sta::max_slew_violation_count]"
puts $out "max_capacitance_violations [sta::max_capacitance_violation_count]"
puts $out "max_fanout_violations [sta::max_fanout_violation_count]"
close $out
# Ports without a delay and unconstrained end points, listed (an empty file is clean).
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock > $::env(REPORTS_DIR)/6_signoff_check_setup.rpt
