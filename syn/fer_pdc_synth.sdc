source [file join [file dirname [info script]] fer_pdc.sdc]

# The reset net is not buffered before placement, so its recovery and removal
# paths are timed by the router's flow only.
set_false_path -from [get_ports rst_ni]
