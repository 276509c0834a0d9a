# Libraries, layout views and file list shared by the synthesis scripts.

# The platform's slow (WC) corner with the RVT cells. The standard cells go first
# because the first file sets the time unit (ps), and the macro comes last. The
# cells that the platform keeps out of its flow are barred.
proc mrw_read_asap7 {platform who} {
  set lib_dir $platform/lib/NLDM
  set std_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
  set macro_libs [list $lib_dir/fakeram7_256x32.lib]
  foreach f [concat $std_libs $macro_libs] {
    if {![file exists $f]} {
      error "$who: library $f does not exist"
    }
  }
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$std_libs
  read_liberty {*}$macro_libs
  read_lef $platform/lef/asap7_tech_1x_201209.lef \
    $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
    $platform/lef/fakeram7_256x32.lef
  source $platform/setRC.tcl
}

# The source files of a file list, which may hold no options
proc mrw_file_list {rtl_f who} {
  set rtl_files {}
  set list_file [open $rtl_f r]
  foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+*" $line] || [string match "-*" $line]} {
      error "$who: option $line in $rtl_f is not handled by this script"
    }
    lappend rtl_files $line
  }
  close $list_file
  return $rtl_files
}
