# =============================================================================
# sta.tcl : slow corner timing of a synthesized netlist
# =============================================================================

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design -no_black_boxes $::env(SYN_DESIGN)
read_sdc $::env(SYN_SDC)

# Reset nets reach every register with no buffer tree before placement, so
# their paths are left to the placed design. The receive-path soft reset of
# the top level is a register output in the control unit.
set reset_ports [get_ports -quiet {i_rst_n i_srst}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set reset_regs [get_cells -quiet -hierarchical $::env(SYN_RESET_REGS)]
if {[llength $reset_regs] > 0} {
  set_false_path -from $reset_regs
}

# Leaf cells, registers and macros
set macros [get_cells -hierarchical -filter {ref_name =~ fake*} *]
puts "SECTION cells"
puts "cells [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]"
puts "flops [expr {[llength [all_registers -cells]] - [llength $macros]}]"
foreach macro $macros {
  puts "macro [get_property $macro ref_name] [get_full_name $macro]"
}

# Slack
puts "SECTION wns"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION hold"
report_worst_slack -min -digits 1

# Worst endpoints and their start points
puts "SECTION endpoints"
report_checks -path_delay max -group_path_count $::env(SYN_PATHS) -endpoint_path_count 1 \
  -format summary -digits 1

# Worst paths in full
puts "SECTION paths"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout} -digits 1

# Paths that leave each unit of a joined netlist, the worst one per unit.
# Every path that the unit runs could not time passes a unit output. The
# unit inputs are not added as a second -through point, because that query
# had not finished after several minutes on the joined cpd_inner.
if {[info exists ::env(SYN_CROSSINGS)]} {
  set units [get_cells -filter {is_hierarchical == 1} *]
  puts "SECTION crossings"
  foreach unit $units {
    set unit_outputs [get_pins -of_objects $unit -filter {direction == output}]
    report_checks -path_delay max -through $unit_outputs -group_path_count 1 \
      -format summary -digits 1
  }
  puts "SECTION crossing paths"
  report_checks -path_delay max \
    -through [get_pins -of_objects $units -filter {direction == output}] \
    -group_path_count 1 -fields {fanout} -digits 1
}
puts "SECTION end"
