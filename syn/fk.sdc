# 400 MHz, one clock for the whole engine
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# CLOCK_MARGIN (ps, default 0) adds to the uncertainty, so a run with it shows whether every
# path still has that much time to spare once synthesis is pressed for it
set clock_margin 0
if {[info exists ::env(CLOCK_MARGIN)]} {
  set clock_margin $::env(CLOCK_MARGIN)
}
set_clock_uncertainty -setup [expr {100 + $clock_margin}] [get_clocks clk]

# jitter does not reach a hold check, which launches and captures on the same edge
set_clock_uncertainty -hold 20 [get_clocks clk]

# port budgets
# Most unit ports face a register of the neighbouring unit, but some paths between units pass
# logic on both sides. Each side gets half the period, the wire between the units included, so
# such a path meets the clock when both units meet their own budgets. The early budgets are the
# neighbour's clock-to-output at the fast corner (inputs) and its hold time with no credit for
# the wire (outputs).
set input_budget [expr {$clock_period * 0.5}]
set output_budget [expr {$clock_period * 0.5}]
set input_early 30
set output_early -20

# The neighbours' registers sit behind the same clock tree, so once the unit has registers the
# port delays count from the clock's arrival at one flip-flop's clock pin, at each corner, and not
# from an ideal edge a whole tree earlier. The RTL read by synthesis has no such pin yet.
set reference {}
catch {
  foreach pin [all_registers -clock_pins] {
    if {[string match */CLK [get_full_name $pin]]} {
      set reference $pin
      break
    }
  }
}
set reference_option {}
if {[llength $reference] > 0} {
  set reference_option [list -reference_pin $reference]
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_budget -clock clk {*}$reference_option $data_inputs
set_input_delay -min $input_early -clock clk {*}$reference_option $data_inputs
set_output_delay -max $output_budget -clock clk {*}$reference_option [all_outputs]
set_output_delay -min $output_early -clock clk {*}$reference_option [all_outputs]

# Port loads. The wire between two units is taken as 250 um of M4 or M5, at the 0.17 to
# 0.19 fF/um of the platform's RC settings about 45 fF, and the neighbour's side as four cell
# inputs of about 0.5 fF (BUFx2, DFFHQNx1). An output drives the wire and those pins (47 fF). An
# input is driven through the same wire by the neighbour's buffer (BUFx4), so its transition and
# the buffer's delay are those of the loaded wire. The values are in the library's unit (1 fF)
# and hold at both corners, the buffer taking each corner's own view.
set port_wire_load 45
set port_pin_load 2
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load $port_wire_load $data_inputs
set_load [expr {$port_wire_load + $port_pin_load}] [all_outputs]

# A RAM wrapper's write mask can reach hundreds of macro pins on one net, which the repair after
# placement left unbuffered (2.7 pF on one buffer in fk_kvdma's copy buffer). The fanout limit
# has such nets split into a tree.
set_max_fanout 32 [current_design]

# The asynchronous reset is not timed until the layout has buffered it. The clock tree step
# takes this exception back and times rst_ni as an input from then on.
set_false_path -from [get_ports rst_ni]
