# Figures of the routed design, one keyword a line, read by check_reports.py
set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# TIMING AT EACH CORNER
puts $figures "recovery_removal_checks $::sta_recovery_removal_checks_enabled"
foreach corner $::env(CORNERS) {
  puts $figures [format "slack %s setup_wns %.2f setup_tns %.2f hold_wns %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# FAILING PATHS
# The worst paths of each corner and kind with a negative slack, for the RTL owners.
set failing_file $::env(REPORTS_DIR)/6_failing.rpt
file delete $failing_file
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 20 \
      -endpoint_path_count 1 -format full >> $failing_file
  }
}

# CONSTRAINTS
# Every port needs a minimum and a maximum delay, and every register a clock.
set constraints_file $::env(REPORTS_DIR)/6_constraints.rpt
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -multiple_clock -loops -generated_clocks > $constraints_file
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
puts $figures "clocks [join [lsort $clock_names] { }]"

# CELLS AND AREA
# Taps and fillers are counted apart. The area is that of report_design_area, every
# cell but the fillers.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set macro_cells 0
set physical_cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isFiller]} {
    incr physical_cells
    continue
  }
  set area [expr {$area + $cell_area}]
  if {$type eq "CORE_WELLTAP" || [string match "ENDCAP*" $type]} {
    incr physical_cells
  } elseif {[$master isBlock]} {
    incr macro_cells
  } else {
    incr logic_cells
  }
}
puts $figures "cells $logic_cells"
puts $figures "macros $macro_cells"
puts $figures "physical_cells $physical_cells"
puts $figures [format "area %.2f" $area]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted {}
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $figures "unrouted_net $name"
}

# DESIGN RULES
# Checked again on the final layout. Every violation starts with this line.
set drc_file $::env(REPORTS_DIR)/6_drc.rpt
file delete $drc_file
drt::check_drc -output_file $drc_file
set drc_count 0
set drc_lines 0
if {[file exists $drc_file]} {
  set fh [open $drc_file r]
  foreach line [split [read $fh] "\n"] {
    if {[string trim $line] ne ""} {
      incr drc_lines
    }
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $fh
}
puts $figures "drc_report_lines $drc_lines"
puts $figures "drc_violations $drc_count"

puts $figures "end"
close $figures
