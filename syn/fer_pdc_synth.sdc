source [file join [file dirname [info script]] fer_pdc.sdc]

# The reset net is not buffered before placement, so recovery and removal at
# the flops' asynchronous pins are timed by the router's flow only. The paths
# from rst_ni through logic to the ready outputs and the intake stay timed.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
