# Commands of the commercial tools, kept here so that the rest of the build
# names only the step. The Makefile includes this file.

SIM_EXE := poppy
ELAB_EXE := gatesyn
SYNTH_EXE := gatesyn
EQUIV_EXE := eqcheck
PNR_EXE := laypnr

# simulate: $(call sim_run,sources and options,top,seed,plusargs)
sim_run = poppy sim --threads 1 --timescale 1ns/1ps $(1) --top $(2) --seed $(3) $(4)

# a random two-state start of every instance of one module: $(call sim_random_start,module,seed)
sim_random_start = --two-state=random:$(2) --two-state-module $(1)

# simulate a netlist from unknown values with delays and timing checks off,
# the cell models read as libraries:
# $(call gls_run,cell models,sources and options,top,seed,plusargs)
gls_run = $(call sim_run,-nospecify $(foreach f,$(1),-v $(f)) $(2),$(3),$(4),$(5))

# lines by which the simulator reports a failed check, assertion or $fatal
SIM_CHECK_PATTERN := ^(ERROR|FATAL):

# elaborate: $(call elab_run,top,sources and options,macro models)
elab_run = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach f,$(3),--ours $(f) --blackbox $(basename $(notdir $(f)))) $(2)

# synthesize: the script reads its settings from the environment
synth_run = gatesyn tools/synth.tcl

# equivalence of a netlist with the RTL: $(call equiv_run,job file)
equiv_run = eqcheck --config $(1)

# version lines for tools/README.rst
tool_versions = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

# messages that make a synthesis run fail, such as an SDC line it could not run
SYNTH_LOG_ERRORS := ^(ERROR|Warning: \[SDC-002\])
# the path reports of the synthesis log
synth_paths = awk '/^=== unit /,/^=== end/' $(1)

# reference of the RTL for the equivalence checker:
# $(call equiv_ref,top,sources and options,libraries,output)
equiv_ref = gatesyn ref --top $(1) -D FER_NO_ASSERT $(foreach l,$(3),--lib $(l)) -o $(4) $(2)

# job file: $(call equiv_job,top,reference,netlist,libraries,stages folder)
equiv_job = printf '%s\n' "input_paths:" \
  "  - ['$(2)', '$(2).boxes']" "  - ['$(3)', '$(2).boxes']" \
  "verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(4),'$(l)'))]" \
  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" \
  "hints: ['$(5)']" "budget_wall_s: 3600"
comma := ,
space := $(subst ,, )

# figures of the layout from the router's reports and the sign-off hook:
# $(PNR_REPORT_RUN) reports_dir logs_dir corners..
PNR_REPORT_RUN = python3 tools/pnr_report.py
