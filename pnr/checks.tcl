# LAYOUT CHECKS
# Runs at the end of the final report, with the routed design, both corners and
# the extracted parasitics loaded. One figure a line, read by the layout script.
set checks [open $::env(REPORTS_DIR)/layout_checks.txt w]

# SLACK BY CORNER
foreach corner {WC BC} {
  puts $checks [format "setup_slack_%s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $checks [format "hold_slack_%s %.2f" $corner [worst_slack -min -corner $corner]]
  puts $checks [format "setup_tns_%s %.2f" $corner [total_negative_slack -max -corner $corner]]
  puts $checks [format "hold_tns_%s %.2f" $corner [total_negative_slack -min -corner $corner]]
}

# RESET TREE
# Recovery and removal at the asynchronous pins, which the slacks above
# include, are reported apart to show that the reset tree is timed.
set async_pins [all_registers -async_pins]
puts $checks "async_pins [llength $async_pins]"
foreach {kind delay} {recovery max removal min} {
  set worst ""
  foreach path [find_timing_paths -to $async_pins -path_delay $delay] {
    set worst [get_property $path slack]
  }
  if {$worst ne ""} {
    puts $checks [format "%s_slack %.2f" $kind $worst]
  }
}

# ROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $checks "unrouted_net [$net getName]"
    }
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "unrouted_nets $unrouted"
close $checks
