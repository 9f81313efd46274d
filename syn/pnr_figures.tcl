# =============================================================================
# pnr_figures.tcl : per-corner slack and routing figures of a layout
# =============================================================================

# Run by the flow's run target on the final design, with the parasitics
# extracted by its final report. The summary script reads every line below.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file [open $::env(REPORTS_DIR)/6_pnr_figures.rpt w]

# Cells and area, leaving out fill, tap and decap cells
set physical_only [find_physical_only_masters]
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $report_file [format "cells %d" $cells]
puts $report_file [format "macros %d" $macros]
puts $report_file [format "area_um2 %.1f" $cell_area]
puts $report_file [format "utilization %.4f" [expr { $cell_area / $core_area }]]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report_file [format "unrouted %d" $unrouted]

# Worst setup and hold slack of each corner, in picoseconds
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report_file [format "setup %s %.1f" $corner \
    [expr { [sta::worst_slack_scene $scene max] * 1e12 }]]
  puts $report_file [format "hold %s %.1f" $corner \
    [expr { [sta::worst_slack_scene $scene min] * 1e12 }]]
}
close $report_file
