# SIGN-OFF FIGURES BY CORNER
# The flow's own metrics give one worst slack over all corners. This report gives each
# corner's setup and hold slack on its own, the nets left without wires and the layout size,
# one section each, for the layout check to read.

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# The worst of the path groups' slacks, in the libraries' time unit (ps on ASAP7)
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    with_output_to_variable text {
      report_checks -path_delay $delay -corner $corner -format slack_only
    }
    set worst {}
    foreach line [split $text "\n"] {
      if {[regexp {^\s*(\S+)\s+(-?[0-9.]+)\s*$} $line -> group slack]} {
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst eq ""} {
      error "corner_report: no $check slack at $corner in: $text"
    }
    puts $report "section $check $corner"
    puts $report "worst_slack_ps $worst"
  }
}

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "section nets"
puts $report "routed $routed"
puts $report "unrouted $unrouted"

# Size
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
puts $report "section size"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "cell_area_um2 [format %.1f $area]"
set die_x [format %.2f [expr {double([$die dx]) / $dbu}]]
set die_y [format %.2f [expr {double([$die dy]) / $dbu}]]
puts $report "die_um $die_x $die_y"
close $report
