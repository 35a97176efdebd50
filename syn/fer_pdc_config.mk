export DESIGN_NAME = fer_pdc
export DESIGN_NICKNAME = fer_pdc
export PLATFORM = asap7

# the netlist comes from synthesis, so the flow reads no RTL
export SDC_FILE = $(FER_ROOT)/syn/fer_pdc.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
# The repair margins are the link's, 15 ps for hold and 60 ps for setup,
# because slack on global routes comes out above the extracted slack. Here
# the worst hold slack at BC still ends a few picoseconds either side of
# zero, on paths into the data RAM's write data.
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 60

# the link's tree, from the two widest buffers with the widest at the root
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -root_buf BUFx24_ASAP7_75t_R \
  -buf_list {BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R}

# the macros in seven columns with their pins toward the logic, and the
# figures of the finished layout with the reset's recovery and removal
export MACRO_PLACEMENT_TCL = $(FER_ROOT)/syn/fer_pdc_macro_place.tcl
export POST_FINAL_REPORT_TCL = $(FER_ROOT)/syn/fer_pdc_signoff.tcl
