# Timing of the synthesized netlist before placement, at every corner

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set summary [open $::env(REPORTS_DIR)/synth_timing.txt w]
set paths_report $::env(REPORTS_DIR)/synth_timing.rpt
set failed 0

# Reset nets
# Only data pins are timed here. The reset tree is not buffered until
# placement, so a single cell drives thousands of reset pins, and every path
# through a net that reaches an asynchronous set or reset pin is cut. The
# routed checks of a unit time them from its rst_ni port. The whole top is
# not placed, so its tree from the synchronizer to the units is timed in no
# run and rests on the units' input budget.
set reset_nets {}
foreach pin [all_registers -async_pins] {
  dict set reset_nets [get_full_name [get_nets -of_objects $pin]] 1
}
if { [dict size $reset_nets] > 0 } {
  set_false_path -through [get_nets [dict keys $reset_nets]]
  puts $summary "reset nets not timed before placement: [lsort [dict keys $reset_nets]]"
}

# Constraint check, which returns 1 when it finds nothing
if { ![check_setup -verbose] } {
  puts $summary "check_setup found unclocked or unconstrained pins (see the timing log)"
  set failed 1
}

# Setup slack and worst paths per corner
foreach corner $::env(CORNERS) {
  set slack [worst_slack -corner $corner -max]
  if { ![string is double -strict $slack] || abs($slack) > 1e20 } {
    puts $summary "$corner: no constrained setup path"
    set failed 1
    continue
  }
  puts $summary [format "%s: worst setup slack %.1f ps" $corner $slack]
  if { $slack < 0 } {
    set failed 1
  }

  puts $summary "$corner: 10 worst paths (slack in ps, start, end)"
  foreach path [find_timing_paths -path_delay max -corner $corner \
                  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
    puts $summary [format "  %8.1f  %s -> %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }

  report_checks -path_delay max -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 >> $paths_report
}

if { $failed } {
  puts $summary "timing: FAILED"
} else {
  puts $summary "timing: met at [join $::env(CORNERS) { and }]"
}
close $summary
exit $failed
