source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set physical_types {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}

# cells and area, fill and tap cells left out
set cells 0
set macros 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [lsearch -exact $physical_types [$master getType]] >= 0 } {
    continue
  } else {
    incr cells
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] }]
}

set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set cell_area [expr { $cell_area / ($dbu * $dbu) }]

# signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

set out [open $::env(REPORTS_DIR)/6_figures.rpt w]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.1f" [expr { 100.0 * $cell_area / $core_area }]]
puts $out "unrouted $unrouted"
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -min]]
}

# Recovery and removal of the asynchronous reset pins, which every run must time. A run with no
# such check writes no line and fails in the report. The timer frees the paths that one search
# found at its next search, so each slack is read at once.
proc worst_async_slack { pins delay corner } {
  set ends [find_timing_paths -to $pins -path_delay $delay -corner $corner \
              -group_path_count 1 -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    return ""
  }
  return [expr { [[lindex $ends 0] slack] * 1e12 }]
}

set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  if { [llength $async_pins] == 0 } {
    break
  }
  set recovery [worst_async_slack $async_pins max $corner]
  set removal [worst_async_slack $async_pins min $corner]
  if { $recovery ne "" && $removal ne "" } {
    puts $out [format "reset %s recovery_ws %.1f removal_ws %.1f pins %d" $corner $recovery $removal \
      [llength $async_pins]]
  }
}
close $out
