# Hook of the layout flow after the clock tree. One latency of the ports' virtual clock spans both
# corners, so a port checked at the fast corner met the slow corner's insertion delay. The hook
# stops the router's alignment and gives the virtual clock the soonest arrival of the tree for
# hold checks and the latest for setup checks, from the latencies the alignment found.
align_virtual_clocks -stop
set fk_latency_file [file join $::env(RESULTS_DIR) port_latency.sdc]
write_sdc $fk_latency_file
set fk_channel [open $fk_latency_file]
set fk_text [read $fk_channel]
close $fk_channel
if {![regexp {set_clock_latency -source -early ([0-9.]+) \[get_clocks \{clk_ports\}\]} $fk_text -> fk_early]
    || ![regexp {set_clock_latency -source -late ([0-9.]+) \[get_clocks \{clk_ports\}\]} $fk_text -> fk_late]} {
  error "pnr_port_latency: no latency of clk_ports in $fk_latency_file"
}
set_clock_latency -source -min $fk_early [get_clocks clk_ports]
set_clock_latency -source -max $fk_late [get_clocks clk_ports]
puts "pnr_port_latency: clk_ports source latency $fk_early for hold, $fk_late for setup"
