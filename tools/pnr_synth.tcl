if {[llength $argv] < 6} {
  error "usage: gatesyn tools/pnr_synth.tcl OUT_DIR RTL_F SDC TOP MACROS THREADS \[NAME=VALUE ..\]"
}
set params [lassign $argv out_dir rtl_f sdc_file top want_macros threads]

if {![info exists ::env(FLOW_HOME)]} {
  error "pnr_synth: FLOW_HOME is not set"
}
set platform $::env(FLOW_HOME)/platforms/asap7
source [file join [file dirname [info script]] asap7_setup.tcl]
mrw_read_asap7 $platform pnr_synth

set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n

# DESIGN
set rtl_files [mrw_file_list $rtl_f pnr_synth]

set param_opts {}
foreach p $params {
  if {![regexp {^[A-Z_]+=[0-9]+$} $p]} {
    error "pnr_synth: parameter '$p' is not NAME=VALUE"
  }
  lappend param_opts -parameter $p
}

read_rtl -top $top -define MRW_MACROS {*}$param_opts {*}$rtl_files
read_sdc $sdc_file

# The inner stages guide the equivalence check of the routed netlist.
file mkdir $out_dir
synthesize -stages $out_dir/stages

# OUTPUTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt

set fh [open $out_dir/results.rpt r]
set results [read $fh]
close $fh
if {![regexp -line {^cells ([0-9]+)$} $results -> cell_count]} {
  error "pnr_synth: FAILED, no cell count in results.rpt"
}
if {![regexp -line {^worst slack (-?[0-9.]+)$} $results -> wns]} {
  error "pnr_synth: FAILED, no worst slack in results.rpt"
}
set macro_count [llength [get_cells -filter {is_macro == true} *]]
puts [format "pnr_synth: %s %s: %d cells, %d macros, worst slack %.1f ps" \
  $top [join $params " "] $cell_count $macro_count $wns]
if {$macro_count != $want_macros} {
  error "pnr_synth: FAILED, $macro_count SRAM macros, $want_macros expected"
}
