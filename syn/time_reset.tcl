# Placement has buffered the reset, so from the clock tree on rst_ni is timed as a data input
# (recovery and removal at every register). The multicycle of one cycle is the default check and
# takes back the false path of the SDC.
set_multicycle_path -reset_path 1 -from [get_ports rst_ni] \
  -comment "rst_ni timed as a normal input after reset buffering"
