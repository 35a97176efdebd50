export DESIGN_NAME = fer_link
export DESIGN_NICKNAME = fer_link
export PLATFORM = asap7

# the netlist comes from synthesis, so the flow reads no RTL
export SDC_FILE = $(FER_ROOT)/syn/fer_link.sdc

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
# Hold repair aims 15 ps past zero. After routing the worst hold slack at BC
# came out 7 to 14 ps below the aim. Compared with an aim of 20 ps, about a
# third fewer registers that feed themselves through an enable multiplexer
# need padding. Such a path shares its whole clock path, so no tree setting
# reaches it.
export HOLD_SLACK_MARGIN = 15
# Setup repair aims 60 ps past zero, because slack on global routes came out
# about 36 ps above the extracted slack on the receive lane pointer paths.
export SETUP_SLACK_MARGIN = 60

# The tree is built from the two widest buffers, with the widest at the root
# in place of the pair of inverters that it would otherwise start with. This
# brings the latest flops nearer the earliest at WC, which is what the inputs
# are held against.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -root_buf BUFx24_ASAP7_75t_R \
  -buf_list {BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R}

# the macros in five columns with their pins toward the logic, and the
# figures of the finished layout for the report
export MACRO_PLACEMENT_TCL = $(FER_ROOT)/syn/macro_place.tcl
export POST_FINAL_REPORT_TCL = $(FER_ROOT)/syn/signoff.tcl
