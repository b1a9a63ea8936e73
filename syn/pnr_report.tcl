# Sign-off figures of one laid-out unit, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}

# Logic cells and their area, leaving out fill, tap and decap cells
set cells 0
set area 0.0
set macros 0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[string match "*FILLER*" [$master getName]] || [string match "TAPCELL*" [$master getName]] ||
      [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Nets without a detailed route
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Violations left by the detailed router. The router writes the report even
# when it is clean, so a missing report fails the run.
set failures {}
set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  lappend failures "no router DRC report"
} else {
  set handle [open $drc_report]
  foreach line [split [read $handle] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr violations
    }
  }
  close $handle
}

set report [open $::env(SJ_REPORT) w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area_um2 %.0f" $area]
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set slack [worst_slack -corner $corner $flag]
    puts $report [format "%s_ws_%s_ps %.1f" $check $corner $slack]
    if {$slack < 0} {
      lappend failures "$check at $corner"
    }
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "drc_violations $violations"
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}
if {$violations > 0} {
  lappend failures "router DRC violations"
}
puts $report [expr {[llength $failures] ? "FAIL [join $failures {, }]" : "PASS"}]
close $report

# Worst paths per corner
sta::redirect_file_begin $::env(SJ_REPORT).paths
foreach corner $::env(CORNERS) {
  puts "Corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 10 -format end
  report_checks -corner $corner -path_delay min -group_path_count 10 -format end
  report_checks -corner $corner -path_delay max -fields {fanout}
}
sta::redirect_file_end

if {[llength $failures]} {
  exit 1
}
