# Hook of the layout flow after the floorplan: the router gives the virtual clock of the port
# delays the insertion delay of the clock tree, and keeps the two aligned at every later step
# (the setting is kept in the design database).
align_virtual_clocks -follow
