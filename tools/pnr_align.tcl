# keep the virtual clock of the port delays at the arrival of clk at the registers, in this
# step and in every later one, which read it back from the database
align_virtual_clocks -follow
