# keep the virtual clock of the port delays at the arrival of clk at the registers, in this
# step and in every later one, which read it back from the database. Each mode takes the arrival
# in its own scenes, so the corners need a mode each (syn/layout/corner_modes.tcl, LPN-0102).
align_virtual_clocks -follow
