if {[llength $argv] < 3} {
  error "usage: gatesyn tools/synth.tcl OUT_DIR RTL_F SDC \[MACROS\] \[SEED\]"
}
lassign $argv out_dir rtl_f sdc_file want_macros seed
if {$want_macros eq ""} {
  set want_macros 2
}
if {$seed eq ""} {
  set seed 0
}
if {![string is integer -strict $seed] || $seed < 0} {
  error "synth: seed $seed is not a whole number"
}

if {![info exists ::env(FLOW_HOME)]} {
  error "synth: FLOW_HOME is not set"
}
set platform $::env(FLOW_HOME)/platforms/asap7
source [file join [file dirname [info script]] asap7_setup.tcl]
mrw_read_asap7 $platform synth

set_thread_count 8
set_design_rules -same_polarity
set_reset_inputs rst_n

# DESIGN
# Parameters stay at their defaults: NUM_CH 2, LANES_PER_CH 2, TAPS_PER_UI 64, NUM_FSP 4.
set rtl_files [mrw_file_list $rtl_f synth]

read_rtl -top mrw_top -define MRW_MACROS {*}$rtl_files
read_sdc $sdc_file

# Seed 0 is the default draw of synthesize.
synthesize -seed $seed

# OUTPUTS
file mkdir $out_dir
write_netlist $out_dir/mrw_top.v
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 10 -format end > $out_dir/paths_end.rpt
report_checks -path_count 10 > $out_dir/paths_full.rpt
report_checks -path_count 5000 -slack_max 0 -format end > $out_dir/paths_failing.rpt
report_memories > $out_dir/memories.rpt

# FIGURES
# Every figure is read back from the reports and checked, so a missing or unparsed
# section stops the run with an error.
proc need {cond what} {
  if {![uplevel 1 [list expr $cond]]} {
    error "synth: FAILED, $what"
  }
}

proc read_report {path} {
  need {[file exists $path]} "report $path was not written"
  set fh [open $path r]
  set text [read $fh]
  close $fh
  return $text
}

# Summary of the run, timed by ideal clocks and wires by fan-out.
set results [read_report $out_dir/results.rpt]
need {[regexp -line {^cells ([0-9]+)$} $results -> cell_count]} "no cell count in results.rpt"
need {[regexp -line {^registers ([0-9]+)$} $results -> register_count]} "no register count in results.rpt"
need {[regexp -line {^area ([0-9.]+)$} $results -> area]} "no area in results.rpt"
need {[regexp -line {^worst slack (-?[0-9.]+)$} $results -> wns]} "no worst slack in results.rpt"
need {[regexp -line {^total negative slack (-?[0-9.]+)$} $results -> tns]} "no total negative slack in results.rpt"

set wns_sta [worst_slack -max]
set tns_sta [total_negative_slack -max]
need {[string is double -strict $wns_sta]} "worst_slack gave no number ($wns_sta)"
need {[string is double -strict $tns_sta]} "total_negative_slack gave no number ($tns_sta)"
need {abs($wns_sta - $wns) < 0.01} "worst slack $wns_sta differs from results.rpt ($wns)"

set area_text [read_report $out_dir/area.rpt]
need {[regexp -line {^area ([0-9.]+)$} $area_text -> design_area]} "no area in area.rpt"
need {abs($design_area - $area) < 0.01} "area.rpt gives $design_area, results.rpt $area"

# Worst slack by the estimate of the layout, over the paths of every kind.
set estimate [read_report $out_dir/estimate.rpt]
set estimate_slacks [regexp -all -inline -line {^Path from .*, slack (-?[0-9.]+)$} $estimate]
need {[llength $estimate_slacks] > 0} "no path in estimate.rpt"
set est_wns {}
foreach {line slack} $estimate_slacks {
  if {$est_wns eq "" || $slack < $est_wns} {
    set est_wns $slack
  }
}

# Macros, counted from the netlist's cells and from the cell report.
set macro_cells [get_cells -filter {is_macro == true} *]
set macro_count [llength $macro_cells]
set cell_usage [read_report $out_dir/cells.rpt]
need {[regexp -line {^\s+([0-9]+)\s+[0-9.]+\s+fakeram7_256x32$} $cell_usage -> usage_macros]} \
  "no fakeram7_256x32 line in cells.rpt"
need {$usage_macros == $macro_count} "cells.rpt lists $usage_macros macros, the netlist $macro_count"

# Ten worst endpoints with their start points.
set paths [read_report $out_dir/paths_end.rpt]
set path_rows [regexp -all -inline -line {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $paths]
set path_count [expr {[llength $path_rows] / 4}]
need {$path_count == 10} "paths_end.rpt holds $path_count parsed paths, not 10"

# Every endpoint with a negative slack.
set failing [read_report $out_dir/paths_failing.rpt]
set failing_count [llength [regexp -all -inline -line {^Endpoint \S+, slack -[0-9.]+, from \S+$} $failing]]
need {($wns < 0) == ($failing_count > 0)} \
  "paths_failing.rpt lists $failing_count endpoints under a worst slack of $wns"

# Ports that no timed path reaches, such as inputs that are ignored and outputs
# tied to a constant. They are listed, not counted as a failure.
set untimed_ports {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set slack [get_property $port slack_max]
  need {[string is double -strict $slack]} "no slack on port [get_full_name $port]"
  if {$slack >= 1e29} {
    lappend untimed_ports [get_full_name $port]
  }
}

set untimed_buses {}
set bus_bits [dict create]
foreach name $untimed_ports {
  regsub {\[[0-9]+\]$} $name {} bus
  dict incr bus_bits $bus
}
dict for {bus bits} $bus_bits {
  lappend untimed_buses "$bus ($bits)"
}

# REPORT
set summary [open $out_dir/summary.txt w]
foreach fh [list stdout $summary] {
  puts $fh "synth: mrw_top, ASAP7 slow corner (RVT SS), clock 1875 ps, seed $seed"
  puts $fh [format "synth: worst setup slack  %10.1f ps" $wns]
  puts $fh [format "synth: total neg. slack   %10.1f ps" $tns]
  puts $fh [format "synth: failing endpoints  %10d" $failing_count]
  puts $fh [format "synth: layout estimate    %10.1f ps worst slack" $est_wns]
  puts $fh [format "synth: cells              %10d (%d registers)" $cell_count $register_count]
  puts $fh [format "synth: area               %10.1f um2" $area]
  puts $fh [format "synth: macros             %10d fakeram7_256x32" $macro_count]
  puts $fh "synth: untimed port bits  [format %10d [llength $untimed_ports]]: [join $untimed_buses {, }]"
  puts $fh "synth: ten worst paths (slack ps, start, end)"
  foreach {line end slack start} $path_rows {
    puts $fh [format "synth:   %9.1f  %s  ->  %s" $slack $start $end]
  }
}
close $summary

need {$macro_count == $want_macros} "$macro_count SRAM macros, $want_macros expected"
puts "synth: done, reports in $out_dir"
