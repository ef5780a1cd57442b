source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset net is not buffered before placement, so recovery checks wait for the layout
set sta_recovery_removal_checks_enabled 0

set macros 0
set instances [[ord::get_db_block] getInsts]
foreach inst $instances {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
puts "cells: [llength $instances], of which macros: $macros"

report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -fields {fanout cap slew} -digits 1
