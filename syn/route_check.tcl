# Checks on the routed design: open nets, router DRC, slew, load and timing at
# both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set summary [open $::env(REPORTS_DIR)/route_check.txt w]
file delete $::env(REPORTS_DIR)/route_timing.rpt
set failed 0

# Nets without routing
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr checked
  if { [$net getWire] == "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $summary "nets without routing: $unrouted of $checked"
if { $checked == 0 || $unrouted != 0 } {
  set failed 1
}

# Router DRC count from the detailed-route metrics. The flow writes a count
# after every router pass, so the last one is the result.
set metrics_file $::env(LOG_DIR)/5_2_route.json
if { ![file exists $metrics_file] } {
  puts $summary "no detailed-route metrics in $metrics_file"
  set failed 1
} else {
  set stream [open $metrics_file r]
  set metrics [read $stream]
  close $stream
  set counts [regexp -all -inline {"detailedroute__route__drc_errors":\s*([0-9]+)} $metrics]
  if { [llength $counts] > 0 } {
    set drc [lindex $counts end]
    puts $summary "router DRC violations: $drc"
    if { $drc != 0 } {
      set failed 1
    }
  } else {
    puts $summary "no router DRC count in $metrics_file"
    set failed 1
  }
}

# Parasitics from extraction
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# Constraint check, which returns 1 when it finds nothing
if { ![check_setup -verbose] } {
  puts $summary "check_setup found unclocked or unconstrained pins (see the log)"
  set failed 1
}

# Slew and load limits of the libraries
set slew_violations [sta::max_slew_violation_count]
set cap_violations [sta::max_capacitance_violation_count]
puts $summary "max slew violations: $slew_violations, max capacitance violations: $cap_violations"
if { $slew_violations != 0 || $cap_violations != 0 } {
  set failed 1
}

# Setup and hold slack per corner
foreach corner {WC BC} {
  foreach {check path_delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$path_delay]
    if { ![string is double -strict $slack] || abs($slack) > 1e20 } {
      puts $summary "$corner: no constrained $check path"
      set failed 1
      continue
    }
    puts $summary [format "%s: worst %s slack %.1f ps" $corner $check $slack]
    if { $slack < 0 } {
      set failed 1
    }
    report_checks -path_delay $path_delay -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 \
      >> $::env(REPORTS_DIR)/route_timing.rpt
  }
}

# Recovery and removal at the asynchronous pins, which the worst slacks
# above include, on a line of their own
set async_pins [all_registers -async_pins]
if { [llength $async_pins] > 0 } {
  foreach corner {WC BC} {
    foreach {check path_delay} {recovery max removal min} {
      set paths [find_timing_paths -to $async_pins -path_delay $path_delay -corner $corner \
                   -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        puts $summary "$corner: no timed $check path"
        set failed 1
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      puts $summary [format "%s: worst %s slack %.1f ps at %s" $corner $check $slack \
        [get_full_name [get_property [lindex $paths 0] endpoint]]]
      if { $slack < 0 } {
        set failed 1
      }
    }
  }
}

if { $failed } {
  puts $summary "routed: FAILED"
} else {
  puts $summary "routed: passed"
}
close $summary
exit $failed
