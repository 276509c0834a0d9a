if {[llength $argv] < 6} {
  error "usage: gatesyn tools/pnr_synth.tcl OUT_DIR RTL_F SDC TOP MACROS THREADS \[NAME=VALUE ..\]"
}
set params [lassign $argv out_dir rtl_f sdc_file top want_macros threads]

if {![info exists ::env(FLOW_HOME)]} {
  error "pnr_synth: FLOW_HOME is not set"
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# LIBRARIES
# The same cells and corner as tools/synth.tcl (RVT, SS), macro last.
set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [list $lib_dir/fakeram7_256x32.lib]
foreach f [concat $std_libs $macro_libs] {
  if {![file exists $f]} {
    error "pnr_synth: library $f does not exist"
  }
}

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$std_libs
read_liberty {*}$macro_libs
read_lef $platform/lef/asap7_tech_1x_201209.lef \
  $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $platform/lef/fakeram7_256x32.lef
source $platform/setRC.tcl

set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n

# DESIGN
set rtl_files {}
set list_file [open $rtl_f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+*" $line] || [string match "-*" $line]} {
    error "pnr_synth: option $line in $rtl_f is not handled by this script"
  }
  lappend rtl_files $line
}
close $list_file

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
