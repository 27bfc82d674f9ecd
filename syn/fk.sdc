# 400 MHz, one clock for the whole engine
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# CLOCK_MARGIN (ps, default 0) adds to the uncertainty, so a run with it shows whether every
# path still has that much time to spare once synthesis is pressed for it
set clock_margin 0
if {[info exists ::env(CLOCK_MARGIN)]} {
  set clock_margin $::env(CLOCK_MARGIN)
}
set_clock_uncertainty [expr {100 + $clock_margin}] [get_clocks clk]

# ports are timed against registers of the neighbours: half the period on each side
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$clk_period * 0.5}] -clock clk $non_clock_inputs
set_input_delay -min 50 -clock clk $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.5}] -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# the asynchronous reset is not timed before placement
set_false_path -from [get_ports rst_ni]
