# =============================================================================
# sta.tcl : slow and fast corner timing of a synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Corners and design
# -----------------------------------------------------------------------------
set corners {wc bc}
foreach name {SYN_LIBS SYN_BC_LIBS} {
  if {[llength $::env($name)] == 0} {
    puts "Error: $name names no library"
    exit 1
  }
}
define_corners {*}$corners
foreach lib $::env(SYN_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner bc $lib
}
read_verilog $::env(SYN_NETLIST)
link_design -no_black_boxes $::env(SYN_DESIGN)
read_sdc $::env(SYN_SDC)

# Leaf cells, registers and macros
set macros [get_cells -hierarchical -filter {ref_name =~ fake*} *]
puts "SECTION cells"
puts "cells [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]"
puts "flops [expr {[llength [all_registers -cells]] - [llength $macros]}]"
foreach macro $macros {
  puts "macro [get_property $macro ref_name] [get_full_name $macro]"
}

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------
# Worst of both corners
puts "SECTION wns"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "SECTION hold"
report_worst_slack -min -digits 1

# Worst slack of the paths between two lists at one corner, or "none" where
# either list is empty or no path joins them
proc worst_slack {corner delay from to} {
  set args [list -path_delay $delay -scenes $corner -sort_by_slack]
  if {$from ne "all"} {
    if {[llength $from] == 0} {
      return none
    }
    lappend args -from $from
  }
  if {$to ne "all"} {
    if {[llength $to] == 0} {
      return none
    }
    lappend args -to $to
  }
  set ends [find_timing_paths {*}$args]
  if {[llength $ends] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

puts "SECTION corners"
foreach corner $corners {
  puts "$corner setup [worst_slack $corner max all all] hold [worst_slack $corner min all all]"
}

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# The soft reset copies are the register of cpd_ctl and the register at the
# boundary of every unit and inner engine. They are found from their output
# nets, back through an inverter or buffer where the mapping put one behind
# the register. A flattened cpd_ctl names the net of its register after its
# o_srst port. The paths into the copies start at i_srst_nxt in a unit run,
# and those of cpd_ctl also end at its o_srst_nxt port.
set registers {}
foreach register [all_registers -cells] {
  dict set registers [get_full_name $register] 1
}

proc driving_register {pin registers} {
  for {set level 0} {$level < 4} {incr level} {
    set cell [get_cells -of_objects $pin]
    if {[dict exists $registers [get_full_name $cell]]} {
      return $cell
    }
    set inputs [get_pins -quiet -of_objects $cell -filter {direction == input}]
    if {[llength $inputs] != 1} {
      return {}
    }
    set pin [get_pins -quiet -of_objects [get_nets -of_objects $inputs] \
               -filter {direction == output}]
    if {[llength $pin] != 1} {
      return {}
    }
  }
  return {}
}

set srst_regs {}
foreach net [get_nets -quiet -hierarchical {*srst_r *u_srst?active_r o_srst}] {
  foreach driver [get_pins -quiet -of_objects $net -filter {direction == output}] {
    if {[get_property [get_cells -of_objects $driver] is_hierarchical]} {
      continue
    }
    set register [driving_register $driver $registers]
    if {[llength $register] == 0} {
      puts "Error: no register drives [get_full_name $net]"
    } else {
      lappend srst_regs $register
    }
  }
}
set srst_ends [concat $srst_regs [get_ports -quiet o_srst_nxt]]
set rst_port [get_ports -quiet i_rst_n]
set axil_handshake [get_ports -quiet {o_axil_awready o_axil_wready o_axil_arready
                                      o_axil_bvalid o_axil_rvalid}]

puts "SECTION reset"
puts "srst_copies [llength $srst_regs]"
foreach corner $corners {
  foreach {group from to} [list srst_in all $srst_ends srst_out $srst_regs all \
                             rst_n $rst_port all rst_n_axil $rst_port $axil_handshake] {
    puts "$group $corner setup [worst_slack $corner max $from $to]\
          hold [worst_slack $corner min $from $to]"
  }
}

# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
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
