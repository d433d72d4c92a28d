# The buffers that drive an output of the unit from a black box's port are kept. Buffer removal
# would otherwise leave a bare wire from port to port, which hold repair does not buffer.
set_dont_touch [get_cells -quiet box_port_*]
