# Checks on the routed design; the run fails if any of them does not hold
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
# Recovery and removal on the reset pins count like setup and hold
set sta_recovery_removal_checks_enabled 1

set failures {}

# Routing complete
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
if { $unrouted > 0 } {
  lappend failures "$unrouted nets are not routed"
}

# Router DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set channel [open $drc_file]
  set violations [regexp -all {violation type} [read $channel]]
  close $channel
  puts "router DRC violations: $violations"
  if { $violations > 0 } {
    lappend failures "$violations router DRC violations"
  }
} else {
  lappend failures "no router DRC report"
}

# Setup and hold over both corners
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_tns -min
report_checks -path_delay max -group_path_count 10 -format summary
if { [llength [get_ports -quiet rst_n]] > 0 } {
  report_checks -from [get_ports rst_n] -path_delay min_max
}
report_checks -path_delay min -group_path_count 10 -format summary
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst {}
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
      set slack [get_property $path slack]
      if { $worst eq {} || $slack < $worst } {
        set worst $slack
      }
    }
    puts [format "worst %s slack at %s: %.1f ps" $check $corner $worst]
  }
}

# Size without fill, tap and decap cells
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![regexp {FILLER|TAPCELL|DECAP} [$master getName]] } {
    incr cells
  }
}
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts [format "cells %d macros %d core area %.1f um2" $cells $macros \
  [expr {[$core dx] / double($dbu) * [$core dy] / double($dbu)}]]

if { [sta::worst_slack -max] < 0 } {
  lappend failures "negative setup slack"
}
if { [sta::worst_slack -min] < 0 } {
  lappend failures "negative hold slack"
}

if { [llength $failures] > 0 } {
  puts "PNR FAILED: [join $failures {, }]"
  exit 1
}
puts "PNR PASSED"
