# Timing of the routed netlist and its extracted parasitics by the open timer, as a
# second opinion on the router's own figures.
foreach name {PNR_TOP PNR_NETLIST PNR_SPEF PNR_SDC PNR_OUT FLOW_HOME} {
  if {![info exists ::env($name)]} {
    error "sta_check: $name is not set"
  }
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# CORNERS
# The files of the platform's WC and BC corners, macro last.
set corner_libs [dict create \
  WC {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
      SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} \
  BC {AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz
      SEQ_RVT_FF_nldm_220123.lib SIMPLE_RVT_FF_nldm_211120.lib.gz}]
define_corners {*}[dict keys $corner_libs]
dict for {corner files} $corner_libs {
  foreach file $files {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$file
  }
  read_liberty -corner $corner $lib_dir/fakeram7_256x32.lib
}

# DESIGN
read_verilog $::env(PNR_NETLIST)
link_design $::env(PNR_TOP)
read_sdc $::env(PNR_SDC)
set_propagated_clock [get_clocks clk]
read_spef $::env(PNR_SPEF)

set out [open $::env(PNR_OUT) w]
foreach corner [dict keys $corner_libs] {
  puts $out [format "sta %s setup_wns %.2f hold_wns %.2f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}
puts $out "end"
close $out
