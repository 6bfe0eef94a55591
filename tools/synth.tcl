# ARGUMENTS
# OPTIONS is one word holding the -G and -D settings, or "-" for none. TARGET is
# "report" for the synthesis report or "layout" for a netlist that goes on to
# layout and an equivalence check.

lassign $argv top out_dir sdc threads options target
set files [lrange $argv 6 end]
if {$target ni {report layout}} {
  error "target $target is not understood"
}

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

# A layout netlist must be provable against the RTL. Registers store the true
# value, because the checker names stored values, and the inner stages are
# kept to guide it.
set build_options {}
if {$target eq "layout"} {
  set_design_rules -same_polarity
  file delete -force $out_dir/stages
  set build_options [list -provable -stages $out_dir/stages]
}

# CONSTRAINTS AND BUILD
# gatesyn spends on area every picosecond that its layout estimate leaves, and the
# ideal-clock timing, which leaves large nets unbuffered, then misses by up to a tenth
# of the period. The build therefore aims at 90 % of the period.
read_sdc $sdc
set_layout_estimate -figures {aim 0.9}
synthesize -effort medium {*}$build_options

# OUTPUTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_design_area > $out_dir/area.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# WORST ENDPOINT BY UNIT
# Register data pins, macro inputs and output ports, grouped by the first
# instance below the top, with the setup slack of report_checks.
set endpoints [all_registers -data_pins]
foreach port [all_outputs] {
  lappend endpoints $port
}
foreach macro [get_cells -hierarchical -filter "is_macro == true"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    lappend endpoints $pin
  }
}

set unit_slack [dict create]
set unit_endpoint [dict create]
foreach endpoint $endpoints {
  set slack [get_property $endpoint slack_max]
  if {$slack > 1e20} {
    continue
  }
  # A pin of the top's own cells has one separator, a port none.
  set path [split [get_full_name $endpoint] /]
  set unit [expr {[llength $path] > 2 ? [lindex $path 0] : $top}]
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
    dict set unit_endpoint $unit $endpoint
  }
}

set report [open $out_dir/unit_slack.txt w]
dict for {unit slack} $unit_slack {
  puts $report [format "%s %.1f %s" $unit $slack [get_full_name [dict get $unit_endpoint $unit]]]
}
close $report

set report [open $out_dir/unit_paths.txt w]
close $report
dict for {unit endpoint} $unit_endpoint {
  report_checks -to [list $endpoint] >> $out_dir/unit_paths.txt
}

# WORST ENDPOINT GROUPS
# The twenty worst endpoints are often the bits of one bus, so endpoints are
# also grouped with their bit indices and register suffixes taken out, and the
# worst path of each of the twenty worst groups is reported.
set group_slack [dict create]
set group_endpoint [dict create]
foreach endpoint $endpoints {
  set slack [get_property $endpoint slack_max]
  if {$slack > 1e20} {
    continue
  }
  regsub -all {\[[0-9]+\]} [get_full_name $endpoint] {[*]} group
  regsub {\$_[A-Z0-9_]+_/} $group {/} group
  if {![dict exists $group_slack $group] || $slack < [dict get $group_slack $group]} {
    dict set group_slack $group $slack
    dict set group_endpoint $group $endpoint
  }
}

set ranked {}
dict for {group slack} $group_slack {
  lappend ranked [list $group $slack]
}
set ranked [lrange [lsort -real -index 1 $ranked] 0 19]

set report [open $out_dir/groups.txt w]
foreach row $ranked {
  puts $report [format "%.1f %s" [lindex $row 1] [lindex $row 0]]
}
close $report

set report [open $out_dir/group_paths.txt w]
close $report
foreach row $ranked {
  report_checks -to [list [dict get $group_endpoint [lindex $row 0]]] >> $out_dir/group_paths.txt
}
