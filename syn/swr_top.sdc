# CLOCK
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT ENVIRONMENT
set reset_ports [get_ports -quiet {rst_n rst_async_n}]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_ports]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# DESIGN RULES
# Synthesis buffers only against a limit set on the design, so the library's
# 320 ps slew limit is repeated here to keep high-fanout nets out of the
# netlist that layout receives.
set_max_transition 320 [current_design]

# PORT DELAYS
# The formatter, the decoder and the APB master each take 30 % of the cycle
# outside the block, and hold their data 40 ps past the edge.
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 40 [all_outputs]
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $reset_ports
set_input_delay -clock clk -min 40 $reset_ports

# RESET EXCEPTIONS
# The block's reset asserts asynchronously and is released through the
# two-flop synchronizer, so no path from that port is timed: rst_n of the top
# and rst_async_n of the synchronizer laid out alone. Every other unit takes
# the synchronized reset on rst_n, whose paths are timed like any input's.
if {[llength [get_cells -quiet u_reset_sync]] > 0} {
  set_false_path -from [get_ports rst_n]
}
set async_reset [get_ports -quiet rst_async_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}

# Synthesis sees the synchronized reset as one unbuffered net to every
# register, so recovery and removal are timed only in layout, where the net
# is buffered after placement. OpenROAD is recognized by its database command.
if {[llength [info commands ord::get_db_block]] == 0} {
  set_false_path -to [all_registers -async_pins]
}
