# SIGN-OFF FIGURES
# One line per figure, read by syn/layout_report.py. A slack of a corner with
# no timed path is written as none, which the report refuses.
set block [ord::get_db_block]
set dbu [expr {double([$block getDefUnits])}]

# CELLS AND AREA
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $dbu / $dbu}]

# ROUTING
# A net with two or more pins and no wire is open.
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN TIEOFF ANALOG}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}

proc slack_text {value} {
  if {abs($value) > 1e20} {
    return none
  }
  return [format %.3f $value]
}

set channel [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $channel "cells $cell_count"
puts $channel [format "area %.1f" $cell_area]
puts $channel [format "utilisation %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $channel "open_nets $open_nets"

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $side]
    set total [sta::total_negative_slack -corner $corner $side]
    puts $channel "$check $corner worst [slack_text $worst] total [slack_text $total]"
  }
}
close $channel
