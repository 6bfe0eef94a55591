# CLOCK
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT ENVIRONMENT
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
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
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min 40 [get_ports rst_n]

# RESET EXCEPTIONS
# rst_n asserts asynchronously and is released through the two-flop
# synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_n]

# Synthesis sees the synchronized reset as one unbuffered net to every
# register, so recovery and removal are timed only in layout, where the net
# is buffered after placement. OpenROAD is recognized by its database command.
if {[llength [info commands ord::get_db_block]] == 0} {
  set_false_path -to [all_registers -async_pins]
}
