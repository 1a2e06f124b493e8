# Corner figures of the routed block

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report_file w]
set path_limit 20

# Slack by corner and check
foreach corner {WC BC} {
  foreach check {max min} {
    set wns [worst_slack -corner $corner -$check]
    set tns [total_negative_slack -corner $corner -$check]
    puts $out [format "slack %s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}

# Worst failing paths, one per endpoint
foreach corner {WC BC} {
  foreach check {max min} {
    set paths [find_timing_paths -corner $corner -path_delay $check \
      -group_path_count $path_limit -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    foreach path $paths {
      puts $out [format "path %s %s %.1f %s %s" $corner $check \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# Count cells, leaving out fillers, taps and other physical-only cells
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type]
      || [string match "ENDCAP*" $type] || [string match "CORE_ANTENNACELL" $type]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out [format "cells %d macros %d area %.1f" $cells $macros $area]

# Count signal nets that connect two or more pins but carry no wire
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets signal $signal_nets unrouted $unrouted"

close $out
puts "Corner figures written to $report_file"
