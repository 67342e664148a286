# Pins of the target array (lk_btb.mk)

# P0 lookup on the left edge of the middle channel
set_io_pin_constraint -pin_names [get_ports {i_p0[*]}] -region left:150-320
