# ARGUMENTS
# OPTIONS is one word holding the -G and -D settings, or "-" for none.

lassign $argv top out_dir sdc threads options
set files [lrange $argv 5 end]

# LIBRARIES
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]]

# The cell libraries come first because the first file sets the time unit.
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
read_liberty $macro_libs

set macro_lefs [lsort [concat [glob $platform/lef/fakeram7_*.lef] [glob $platform/lef/fakeregfile_*.lef]]]
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $macro_lefs

# DESIGN
set_thread_count $threads
set rtl_options {}
if {$options ne "-"} {
  foreach option $options {
    switch -glob -- $option {
      -G* { lappend rtl_options -parameter [string range $option 2 end] }
      -D* { lappend rtl_options -define [string range $option 2 end] }
      default { error "option $option is not understood" }
    }
  }
}
read_rtl -top $top -unit_per_file {*}$rtl_options {*}$files
set_keep_hierarchy -all -across

# CONSTRAINTS AND BUILD
read_sdc $sdc
synthesize -effort medium

# OUTPUTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_design_area > $out_dir/area.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_estimate > $out_dir/estimate.txt
