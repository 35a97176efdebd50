# the link's settings, with the controller's design, constraints, macro
# columns and report
include $(FER_ROOT)/syn/config.mk

export DESIGN_NAME = fer_pdc
export DESIGN_NICKNAME = fer_pdc
export SDC_FILE = $(FER_ROOT)/syn/fer_pdc.sdc

# the macros in seven columns with their pins toward the logic, and the
# figures of the finished layout with the reset's recovery and removal
export MACRO_PLACEMENT_TCL = $(FER_ROOT)/syn/fer_pdc_macro_place.tcl
export POST_FINAL_REPORT_TCL = $(FER_ROOT)/syn/fer_pdc_signoff.tcl
