SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.SUFFIXES:

TOP := fer_link
RTL_DIR := rtl
RTL_LIST = $(RTL_DIR)/fer_link.f
MACRO_LIST = $(RTL_DIR)/macros.f
MACRO_MODELS = $(addprefix $(RTL_DIR)/,$(shell cat $(MACRO_LIST) 2>/dev/null))
LINT_CONFIG := rtl/lint.vlt

# shipped builds of the link as lanes x slots, the first is the default
BUILDS := 8x128 8x64 8x192 8x256 4x128
DEFAULT_BUILD := $(firstword $(BUILDS))
lanes_of = $(firstword $(subst x, ,$(1)))
slots_of = $(lastword $(subst x, ,$(1)))
build_params = -GNUM_LANES=$(call lanes_of,$(1)) -GSLOT_DEPTH=$(call slots_of,$(1))

# shipped builds of the persistence-domain controller, the first is the default
PDC_TOP := fer_pdc
PDC_LIST = $(RTL_DIR)/fer_pdc.f
PDC_BUILDS := d128 d64 d192 d256 small large
pdc_params.d128 := DEPTH=128
pdc_params.d64 := DEPTH=64
pdc_params.d192 := DEPTH=192
pdc_params.d256 := DEPTH=256
pdc_params.small := DEPTH=64 ADDR_W=28 TAG_W=6 READS=8 FLUSHES=4
pdc_params.large := DEPTH=256 ADDR_W=40 TAG_W=12 READS=64 FLUSHES=32
pdc_build_params = $(addprefix -G,$(pdc_params.$(1)))

# a lint or elaboration run is named block-build
run_block = $(firstword $(subst -, ,$(1)))
run_build = $(patsubst $(call run_block,$(1))-%,%,$(1))
run_top = $(if $(filter pdc,$(call run_block,$(1))),$(PDC_TOP),$(TOP))
run_list = $(if $(filter pdc,$(call run_block,$(1))),$(PDC_LIST),$(RTL_LIST))
run_params = $(if $(filter pdc,$(call run_block,$(1))),$(call pdc_build_params,$(call run_build,$(1))),$(call build_params,$(call run_build,$(1))))
ALL_BUILDS := $(addprefix link-,$(BUILDS)) $(addprefix pdc-,$(PDC_BUILDS))

JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7

include tools/tools.mk
SIM ?= $(SIM_EXE)

need_tool = command -v $(1) >/dev/null || { echo "error: $(1) is not installed" >&2; exit 1; }
need_file = for f in $(1); do [ -f "$$f" ] || { echo "error: $$f is missing" >&2; exit 1; }; done

.SECONDEXPANSION:
.PHONY: all lint test coverage elab synth gls pnr mutants formal model clean FORCE
FORCE:

all: lint test elab

clean:
	rm -rf build

# lint

LINT_RUNS := $(foreach b,$(ALL_BUILDS),build/lint/verilator-$(b).log build/lint/slang-$(b).log)

lint: $(LINT_RUNS)
	@echo "lint clean on $(ALL_BUILDS)"

build/lint/verilator-%.log: FORCE
	@$(call need_tool,verilator)
	@$(call need_file,$(call run_list,$*) $(MACRO_LIST) $(LINT_CONFIG))
	@mkdir -p $(@D)
	@verilator --lint-only -Wall $(LINT_CONFIG) -F $(MACRO_LIST) -F $(call run_list,$*) \
	  --top-module $(call run_top,$*) $(call run_params,$*) > $@ 2>&1 \
	  || { cat $@; echo "error: verilator lint failed on $*" >&2; exit 1; }

build/lint/slang-%.log: FORCE
	@$(call need_tool,slang)
	@$(call need_file,$(call run_list,$*) $(MACRO_LIST))
	@mkdir -p $(@D)
	@slang --quiet -Wextra -Werror -F $(MACRO_LIST) -F $(call run_list,$*) \
	  --top $(call run_top,$*) $(call run_params,$*) > $@ 2>&1 \
	  || { cat $@; echo "error: slang failed on $*" >&2; exit 1; }

# elaboration for synthesis, refusing latches, loops and bad drivers

elab: $(foreach b,$(ALL_BUILDS),build/elab/$(b).log)
	@echo "elaboration clean on $(ALL_BUILDS)"

build/elab/%.log: FORCE
	@$(call need_tool,$(ELAB_EXE))
	@$(call need_file,$(call run_list,$*) $(MACRO_MODELS))
	@mkdir -p $(@D)
	@$(call elab_run,$(call run_top,$*),$(call run_params,$*) -F $(call run_list,$*),$(MACRO_MODELS)) > $@ 2>&1 \
	  || { cat $@; echo "error: elaboration failed on $*" >&2; exit 1; }

# tests, from the fragments of each test group

BUILD := build/test
TESTS :=
include $(wildcard dv/unit/*/unit.mk dv/top/*.mk dv/top/*/unit.mk model/*.mk)

KNOWN_FAILING := dv/known_failing.txt
RUN_TESTS := $(or $(TESTS_ONLY),$(TESTS))
ifeq ($(SIM),verilator)
RUN_DIR ?= build/$(if $(COVERAGE),vcov,vtest)
CHECK_PATTERN := ^%(Error|Fatal)
else
RUN_DIR ?= $(BUILD)
CHECK_PATTERN := $(SIM_CHECK_PATTERN)
endif
ALL_RUNS = $(foreach t,$(RUN_TESTS),$(foreach s,$(or $($(t).seeds),1),$(RUN_DIR)/$(t)/$(s)/status))

test_name = $(patsubst %/,%,$(dir $(1)))
# a test names its block's file list in .list, the link's by default
test_sources = -F $(MACRO_LIST) -F $(RTL_DIR)/$(or $($(1).list),fer_link.f) $(foreach f,$($(1).files),-F $(f)) \
  $(addprefix +define+,$($(1).defines)) $(addprefix -G,$($(1).params))
run_args = +build_dir=$(1) $($(2).args)

# A run passes only on a zero exit, no failed check in its log and the line
# TEST PASSED. The verdict goes into its status file, so one failing run
# never stops the others. A run listed as known failing is excused only when
# a check failed, never when it crashed, timed out or did not build.
judge = if [ $$rc -eq 124 ]; then echo timeout; \
  elif grep -Eq '$(or $(2),$(CHECK_PATTERN))' $(1); then echo check; \
  elif [ $$rc -ne 0 ]; then echo error; \
  elif ! grep -qx 'TEST PASSED' $(1); then echo no-pass; \
  else echo pass; fi

test: $(ALL_RUNS)
	@[ -n "$(RUN_TESTS)" ] || { echo "error: no tests found" >&2; exit 1; }
	@unknown="$(filter-out $(TESTS),$(RUN_TESTS))"; [ -z "$$unknown" ] || { echo "error: unknown test $$unknown" >&2; exit 1; }
	@[ -f $(KNOWN_FAILING) ] || { echo "error: $(KNOWN_FAILING) is missing" >&2; exit 1; }
	@if grep -Ev '^[[:space:]]*$$' $(KNOWN_FAILING) | grep -Ev '^[^#[:space:]]+[[:space:]]*#[[:space:]]*[^[:space:]]' ; then \
	  echo "error: every line of $(KNOWN_FAILING) needs a test name and a reason after #" >&2; exit 1; fi
	@passed=0; failed=0; unexpected=0; \
	for status in $(ALL_RUNS); do \
	  run=$${status#$(RUN_DIR)/}; run=$${run%/status}; name=$${run%/*}; \
	  result=$$(cat $$status 2>/dev/null || echo missing); \
	  known=no; grep -Eq "^$$name[[:space:]]*#" $(KNOWN_FAILING) && known=yes; \
	  if [ "$$result" = pass ]; then passed=$$((passed + 1)); \
	    [ $$known = no ] || echo "PASS $$run, listed as known failing"; \
	  else failed=$$((failed + 1)); \
	    if [ $$known = yes ] && [ "$$result" = check ]; then echo "FAIL $$run ($$result), known failing"; \
	    else unexpected=$$((unexpected + 1)); echo "FAIL $$run ($$result), see $${status%/status}"; fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]

$(BUILD)/%/pre.status: FORCE
	@mkdir -p $(@D)
	@if ( true; $($*.pre) ) > $(@D)/pre.log 2>&1; then echo pass > $@; \
	else echo "error: pre step of $* failed (see $(@D)/pre.log)" >&2; echo pre > $@; fi

ifeq ($(SIM),verilator)
VERILATOR_FLAGS := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -O2 --x-assign unique --x-initial unique \
  $(if $(COVERAGE),--coverage-line --coverage-user)

# Tests that differ only in their plusargs share one build.
build_key = $(firstword $(shell printf '%s' '$($(1).top)|$($(1).files)|$($(1).params)|$($(1).defines)' | md5sum))
$(foreach t,$(TESTS),$(eval $(t).key := $(call build_key,$(t))))
$(foreach t,$(TESTS),$(if $(key_test.$($(t).key)),,$(eval key_test.$($(t).key) := $(t))))

# The test sequence, an initial-block coroutine of over 50,000 lines, builds as
# slow code without optimization, because gcc at -Os had not finished it in 14 minutes.
long_sequences = $$(cd $(1) && awk '/^VlCoroutine .*___eval_initial__.*{$$/ { start = FNR } \
  start && /^}/ { if (FNR - start > 50000) print substr(FILENAME, 1, length(FILENAME) - 4); start = 0 }' \
  $$(ls *.cpp | grep -v Slow) | sort -u | tr '\n' ' ')

# the C++ build joins the job server of the calling make
$(RUN_DIR)/obj/%/build.status: FORCE
	@$(call need_tool,verilator)
	@mkdir -p $(@D)
	@top=$($(key_test.$*).top); \
	if verilator $(VERILATOR_FLAGS) -Mdir $(@D) -o sim --top-module $$top \
	  $(call test_sources,$(key_test.$*)) > $(@D)/build.log 2>&1 \
	  && seq="$(call long_sequences,$(@D))" \
	  && $(MAKE) --no-print-directory -C $(@D) -f V$$top.mk \
	    "VM_FAST=\$$(filter-out $$seq,\$$(VM_CLASSES_FAST) \$$(VM_SUPPORT_FAST))" \
	    "VM_SLOW=\$$(VM_CLASSES_SLOW) \$$(VM_SUPPORT_SLOW) $$seq" >> $(@D)/build.log 2>&1; \
	then echo pass > $@; else echo error > $@; fi

$(RUN_DIR)/%/status: $(BUILD)/$$(call test_name,$$*)/pre.status \
    $(RUN_DIR)/obj/$$($$(call test_name,$$*).key)/build.status FORCE
	@rm -rf $(@D)/*.log $(@D)/coverage.dat; mkdir -p $(@D)
	@name=$(call test_name,$*); obj=$(RUN_DIR)/obj/$($(call test_name,$*).key); \
	if ! grep -qx pass $(BUILD)/$$name/pre.status; then echo pre > $@; exit 0; fi; \
	if ! grep -qx pass $$obj/build.status; then echo error > $@; exit 0; fi; \
	rc=0; timeout $(TEST_TIMEOUT) $$obj/sim +verilator+seed+$(notdir $*) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(@D)/coverage.dat \
	  $(call run_args,$(@D),$(call test_name,$*)) > $(@D)/sim.log 2>&1 || rc=$$?; \
	$(call judge,$(@D)/sim.log) > $@
else
$(RUN_DIR)/%/status: $(BUILD)/$$(call test_name,$$*)/pre.status FORCE
	@$(call need_tool,$(SIM_EXE))
	@rm -rf $(@D); mkdir -p $(@D)
	@name=$(call test_name,$*); \
	if ! grep -qx pass $(BUILD)/$$name/pre.status; then echo pre > $@; exit 0; fi; \
	rc=0; timeout $(TEST_TIMEOUT) $(call sim_run,$(call test_sources,$(call test_name,$*)) $(if $($(call test_name,$*).random_start),$(call sim_random_start,$($(call test_name,$*).random_start),$(notdir $*))),$($(call test_name,$*).top),$(notdir $*),$(call run_args,$(@D),$(call test_name,$*))) \
	  > $(@D)/sim.log 2>&1 || rc=$$?; \
	$(call judge,$(@D)/sim.log) > $@
endif

# line and branch coverage from the Verilator runs

COVERAGE_GATE := 90

# The coverage runs, like each mutant, write their pre steps (such as the codec
# vectors) to a folder of their own, because under make -j the simulator's runs
# may still be reading those of build/test.
coverage:
	@$(call need_tool,verilator_coverage)
	@$(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 BUILD=build/vcov/pre
	@mkdir -p build/coverage
	@dats=$$(find build/vcov -name coverage.dat); [ -n "$$dats" ] || { echo "error: no coverage data" >&2; exit 1; }; \
	verilator_coverage --write-info build/coverage/all.info $$dats > build/coverage/merge.log
	@awk -F'[:,]' '/^SF:/ { keep = ($$2 ~ /(^|\/)rtl\// && $$2 !~ /rtl\/macros\//) } \
	  keep && /^DA:/ { lines++; if ($$3 > 0) lines_hit++ } \
	  keep && /^BRDA:/ { branches++; if ($$5 != "-" && $$5 > 0) branches_hit++ } \
	  END { printf "line %.1f%% (%d of %d)\nbranch %.1f%% (%d of %d)\n", \
	    lines ? 100 * lines_hit / lines : 0, lines_hit, lines, \
	    branches ? 100 * branches_hit / branches : 0, branches_hit, branches }' \
	  build/coverage/all.info | tee build/coverage/summary.txt
	@[ -n "$$(awk '/^line .* of [1-9]/' build/coverage/summary.txt)" ] \
	  || { echo "error: no RTL lines in the coverage data" >&2; exit 1; }
	@awk -v gate=$(COVERAGE_GATE) '{ sub(/%/, "", $$2); if ($$2 + 0 < gate) { print "error: " $$1 " coverage " $$2 "% is below " gate "%"; bad = 1 } } \
	  END { exit bad }' build/coverage/summary.txt

# synthesis on the slow corner, the large arrays on macros, of the default
# build or of another shipped one (make synth SYNTH_BUILD=4x128), of the link
# or of the controller (make synth SYNTH_BLOCK=pdc)

SYNTH_BLOCK ?= link
ifeq ($(SYNTH_BLOCK),pdc)
SYNTH_TOP := $(PDC_TOP)
SYNTH_BUILDS := $(PDC_BUILDS)
SYNTH_BUILD ?= $(firstword $(PDC_BUILDS))
SYNTH_DIR := build/synth-pdc$(if $(filter-out $(firstword $(PDC_BUILDS)),$(SYNTH_BUILD)),-$(SYNTH_BUILD))
SYNTH_LIST = $(PDC_LIST)
SYNTH_SDC := syn/fer_pdc_synth.sdc
synth_params = $(pdc_params.$(SYNTH_BUILD))
else
SYNTH_TOP := $(TOP)
SYNTH_BUILDS := $(BUILDS)
SYNTH_BUILD ?= $(DEFAULT_BUILD)
SYNTH_DIR := build/synth$(if $(filter-out $(DEFAULT_BUILD),$(SYNTH_BUILD)),-$(SYNTH_BUILD))
SYNTH_LIST = $(RTL_LIST)
SYNTH_SDC := syn/synth.sdc
synth_params = $(subst -G,,$(call build_params,$(SYNTH_BUILD)))
endif
LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS = $(addprefix $(LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
# macro libraries last, because the first library sets the units
MACRO_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib $(LIB_DIR)/fakeregfile_64x64.lib
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth: $(SYNTH_DIR)/$(SYNTH_TOP).v
	@$(call synth_paths,$(SYNTH_DIR)/synth.log) > $(SYNTH_DIR)/paths.txt
	@for f in summary.txt paths.txt; do [ -s $(SYNTH_DIR)/$$f ] \
	  || { echo "error: $(SYNTH_DIR)/$$f is missing or empty" >&2; exit 1; }; done
	@for key in cells macros area worst_setup_slack input_slack; do grep -q "^$$key " $(SYNTH_DIR)/summary.txt \
	  || { echo "error: the synthesis summary lacks $$key" >&2; exit 1; }; done
	@grep -q '^=== end' $(SYNTH_DIR)/paths.txt || { echo "error: path report incomplete" >&2; exit 1; }
	@for group in $$(awk '$$1 == "input_slack" {print $$2}' $(SYNTH_DIR)/summary.txt); do \
	  grep -q "^=== input $$group " $(SYNTH_DIR)/paths.txt \
	    || { echo "error: no path report from input $$group" >&2; exit 1; }; done
	@echo "$(SYNTH_BLOCK) build $(SYNTH_BUILD)"; cat $(SYNTH_DIR)/summary.txt
	@echo "worst paths by unit and from each input in $(SYNTH_DIR)/paths.txt"

$(SYNTH_DIR)/$(SYNTH_TOP).v: FORCE
	@[ -n "$(filter $(SYNTH_BUILD),$(SYNTH_BUILDS))" ] || { echo "error: $(SYNTH_BUILD) is not one of $(SYNTH_BUILDS)" >&2; exit 1; }
	@$(call need_tool,$(SYNTH_EXE))
	@$(call need_file,$(SYNTH_LIST) syn/$(SYNTH_TOP).sdc $(SYNTH_SDC) $(SLOW_LIBS) $(MACRO_LIBS))
	@rm -rf $(@D); mkdir -p $(@D)
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_DIR=$(SYNTH_DIR) SYNTH_LIST=$(SYNTH_LIST) SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_PARAMS="$(synth_params)" \
	  SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" THREADS=$(JOBS) \
	  $(synth_run) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; echo "error: synthesis failed" >&2; exit 1; }
	@! grep -E '$(SYNTH_LOG_ERRORS)' $(SYNTH_DIR)/synth.log || { echo "error: synthesis reported the lines above" >&2; exit 1; }
	@[ -s $@ ] || { echo "error: no netlist written" >&2; exit 1; }

# gate-level runs of the default build's netlist from unknown values, of the
# link or of the controller (make gls SYNTH_BLOCK=pdc), outside CI

ifeq ($(SYNTH_BLOCK),pdc)
GLS_DIR := build/gls-pdc
GLS_TESTS := pdc_pf_unreleased pdc_reset_known
# the controller's testbench takes its port types from the RTL package
GLS_PACKAGES := $(RTL_DIR)/fer_pdc_pkg.sv
else
GLS_DIR := build/gls
GLS_TESTS := top_traffic top_reset_known
GLS_PACKAGES :=
endif
GLS_NETLIST := $(SYNTH_DIR)/$(SYNTH_TOP).v
GLS_TIMEOUT ?= 3600
CELL_MODEL_DIR = $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS = $(addprefix $(CELL_MODEL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v) $(CELL_MODEL_DIR)/empty.v
GLS_RUNS = $(foreach t,$(GLS_TESTS),$(foreach s,$(or $($(t).seeds),1),$(GLS_DIR)/$(t)/$(s)/status))
gls_sources = $(MACRO_MODELS) $(GLS_NETLIST) $(GLS_PACKAGES) +define+FER_GATE_LEVEL \
  $(foreach f,$($(1).files),-F $(f)) $(addprefix -G,$($(1).params))

gls: $(GLS_RUNS)
	@passed=0; failed=0; \
	for status in $(GLS_RUNS); do \
	  run=$${status#$(GLS_DIR)/}; run=$${run%/status}; \
	  result=$$(cat $$status 2>/dev/null || echo missing); \
	  seconds=$$(cat $${status%/status}/seconds 2>/dev/null || echo '?'); \
	  if [ "$$result" = pass ]; then passed=$$((passed + 1)); echo "PASS $$run in $$seconds s"; \
	  else failed=$$((failed + 1)); echo "FAIL $$run ($$result) in $$seconds s, see $${status%/status}"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The netlist must be newer than every RTL source, because a stale one would
# pass on a design that is no longer there.
$(GLS_DIR)/%/status: FORCE
	@$(call need_tool,$(SIM_EXE))
	@$(call need_file,$(GLS_NETLIST) $(CELL_MODELS) $(MACRO_MODELS))
	@stale=$$(find rtl -newer $(GLS_NETLIST) -type f | head -1); \
	[ -z "$$stale" ] || { echo "error: $$stale is newer than $(GLS_NETLIST), run make synth" >&2; exit 1; }
	@name=$(call test_name,$*); \
	[ "$($(call test_name,$*).params)" = "$(synth_params)" ] \
	  || { echo "error: $$name is not a test of the synthesized build $(SYNTH_BUILD)" >&2; exit 1; }
	@rm -rf $(@D); mkdir -p $(@D)
	@rc=0; start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(call gls_run,$(CELL_MODELS),$(call gls_sources,$(call test_name,$*)),$($(call test_name,$*).top),$(notdir $*),$(call run_args,$(@D),$(call test_name,$*))) \
	  > $(@D)/sim.log 2>&1 || rc=$$?; \
	echo $$(($$(date +%s) - start)) > $(@D)/seconds; \
	$(call judge,$(@D)/sim.log,$(SIM_CHECK_PATTERN)) > $@

# place and route of the synthesized netlist at both corners, then equivalence
# of the routed netlist with the RTL, of the link's default build or of the
# controller's (make pnr SYNTH_BLOCK=pdc); outside CI

ifeq ($(SYNTH_BLOCK),pdc)
PNR_DIR := build/pnr-pdc
PNR_CONFIG := syn/fer_pdc_config.mk
PNR_SOURCES = $(call pdc_build_params,$(SYNTH_BUILD)) -F $(PDC_LIST)
# the controller's report adds the reset's recovery and removal slack
PNR_REPORT_OPTIONS := --reset
else
PNR_DIR := build/pnr
PNR_CONFIG := syn/config.mk
PNR_SOURCES = $(call build_params,$(SYNTH_BUILD)) -F $(RTL_LIST)
PNR_REPORT_OPTIONS :=
endif
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(SYNTH_TOP)/base
PNR_CORNERS := WC BC

pnr: synth
	@[ "$(SYNTH_BUILD)" = "$(firstword $(SYNTH_BUILDS))" ] || { echo "error: place and route takes the default build only" >&2; exit 1; }
	@[ -f "$(FLOW_HOME)/Makefile" ] || { echo "error: the flow scripts are not found under FLOW_HOME" >&2; exit 1; }
	@$(call need_tool,$(PNR_EXE))
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)
	@$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	  FER_ROOT=$(CURDIR) SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(JOBS) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "error: place and route failed (see $(PNR_DIR)/flow.log)" >&2; exit 1; }
	@status=0; $(PNR_REPORT_RUN) $(PNR_REPORT_OPTIONS) $(PNR_DIR)/reports/asap7/$(SYNTH_TOP)/base \
	  $(PNR_DIR)/logs/asap7/$(SYNTH_TOP)/base $(PNR_CORNERS) > $(PNR_DIR)/summary.txt || status=$$?; \
	  cat $(PNR_DIR)/summary.txt; [ $$status -ne 1 ] || exit 1; echo $$status > $(PNR_DIR)/summary.status
	@mkdir -p $(PNR_DIR)/equiv/in
	@cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/equiv/in/routed.v
	@$(call equiv_ref,$(SYNTH_TOP),$(PNR_SOURCES),$(SLOW_LIBS) $(MACRO_LIBS),$(PNR_DIR)/equiv/in/ref.v)
	@$(call equiv_job,$(SYNTH_TOP),in/ref.v,in/routed.v,$(SLOW_LIBS) $(MACRO_LIBS),$(CURDIR)/$(SYNTH_DIR)/stages) > $(PNR_DIR)/equiv/job.yaml
	@cd $(PNR_DIR)/equiv && $(call equiv_run,job.yaml) > equiv.log 2>&1 \
	  || { tail -20 equiv.log; echo "error: the routed netlist is not proved equal to the RTL" >&2; exit 1; }
	@echo "routed netlist proved equal to the RTL"
	@[ "$$(cat $(PNR_DIR)/summary.status)" -eq 0 ] || { echo "error: the layout is not clean" >&2; exit 1; }

# planted faults, each applied to its own copy of rtl/, from the link's table
# and the controller's, whose rows run as pdc-N (make mutants MUTANTS_ONLY=pdc
# runs the controller's rows alone, MUTANTS_ONLY=link the link's)

MUTANT_TABLE := dv/mutants/table.tsv
PDC_MUTANT_TABLE := dv/mutants/pdc_table.tsv
MUTANT_UNITS := dv/mutants/enabled_units.txt
# rows proved equivalent, each by its job dv/mutants/equivalent/<id>.eqy
MUTANT_EQUIVALENT := dv/mutants/equivalent.txt
PDC_MUTANT_EQUIVALENT := dv/mutants/pdc_equivalent.txt
MUTANT_FILES := $(MUTANT_TABLE) $(PDC_MUTANT_TABLE) $(MUTANT_UNITS) $(MUTANT_EQUIVALENT) $(PDC_MUTANT_EQUIVALENT)
EQUIV_TIMEOUT ?= 1800
table_ids = $(shell awk -F'\t' '!/^\#/ && $$1 != "id" {print $$1}' $(1) 2>/dev/null)
LINK_MUTANT_IDS := $(call table_ids,$(MUTANT_TABLE))
PDC_MUTANT_IDS := $(addprefix pdc-,$(call table_ids,$(PDC_MUTANT_TABLE)))
MUTANT_IDS := $(LINK_MUTANT_IDS) $(PDC_MUTANT_IDS)
RUN_MUTANTS = $(foreach m,$(or $(MUTANTS_ONLY),$(MUTANT_IDS)),$(if $(filter pdc,$(m)),$(PDC_MUTANT_IDS),$(if $(filter link,$(m)),$(LINK_MUTANT_IDS),$(m))))
mutant_row = $(patsubst pdc-%,%,$(1))
mutant_table = $(if $(filter pdc-%,$(1)),$(PDC_MUTANT_TABLE),$(MUTANT_TABLE))
mutant_equivalent = $(if $(filter pdc-%,$(1)),$(PDC_MUTANT_EQUIVALENT),$(MUTANT_EQUIVALENT))
mutant_field = $$(awk -F'\t' -v id=$(call mutant_row,$(1)) '$$1 == id {print $$$(2)}' $(call mutant_table,$(1)))

mutants: $(foreach id,$(RUN_MUTANTS),build/mutants/$(id)/result)
	@$(call need_file,$(MUTANT_FILES))
	@[ -n "$(RUN_MUTANTS)" ] || { echo "error: no mutant rows to run" >&2; exit 1; }
	@unknown="$(filter-out $(MUTANT_IDS),$(RUN_MUTANTS))"; [ -z "$$unknown" ] || { echo "error: unknown mutant $$unknown" >&2; exit 1; }
	@for waivers in $(MUTANT_EQUIVALENT) $(PDC_MUTANT_EQUIVALENT); do \
	  if grep -Ev '^[[:space:]]*$$' $$waivers | grep -Ev '^[0-9]+[[:space:]]+#[[:space:]]*[^[:space:]]'; then \
	    echo "error: every line of $$waivers needs a row id and a reason after #" >&2; exit 1; fi; \
	  [ $$(grep -Ec '^[0-9]' $$waivers) -le 2 ] || { echo "error: more than two rows of $$waivers waived as equivalent" >&2; exit 1; }; \
	done
	@killed=0; equivalent=0; survived=0; broken=0; notrun=0; \
	for id in $(RUN_MUTANTS); do \
	  result=$$(cat build/mutants/$$id/result 2>/dev/null || echo missing); echo "$$id $$result"; \
	  case $$result in killed*) killed=$$((killed + 1));; equivalent*) equivalent=$$((equivalent + 1));; \
	    survived*) survived=$$((survived + 1));; not-run*) notrun=$$((notrun + 1));; *) broken=$$((broken + 1));; esac; \
	done; \
	echo "$$killed killed, $$equivalent proved equivalent, $$survived survived, $$broken not judged, $$notrun not run, of $(words $(RUN_MUTANTS)) rows"; \
	[ $$survived -eq 0 ] && [ $$broken -eq 0 ]

# A build error, a wall-clock time-out or a line that no longer matches is no
# kill, and neither is a failure of the pre step.
build/mutants/%/result: FORCE
	@$(call need_file,$(MUTANT_FILES))
	@rm -rf $(@D); mkdir -p $(@D)
	@file=$(call mutant_field,$*,2); line=$(call mutant_field,$*,3); \
	unit=$(call mutant_field,$*,6); test=$(call mutant_field,$*,7); \
	[ -n "$$file" ] || { echo "error: no row $(call mutant_row,$*) in $(call mutant_table,$*)" >&2; exit 1; }; \
	if ! grep -qx "$$unit" $(MUTANT_UNITS); then echo "not-run, unit $$unit not enabled" > $@; exit 0; fi; \
	cp -r rtl $(@D)/rtl; \
	if ! OLD=$(call mutant_field,$*,4) NEW=$(call mutant_field,$*,5) awk -v n=$$line \
	  'NR == n { indent = $$0; sub(/[^ \t].*$$/, "", indent); text = $$0; sub(/^[ \t]+/, "", text); \
	    if (text != ENVIRON["OLD"]) exit 3; $$0 = indent ENVIRON["NEW"] } { print }' \
	  $$file > $(@D)/mutated; then echo "stale, line $$line of $$file does not match" > $@; exit 0; fi; \
	cp $(@D)/mutated $(@D)/$$file; \
	if grep -Eq '^$(call mutant_row,$*)[[:space:]]' $(call mutant_equivalent,$*); then \
	  cp -r rtl $(@D)/gold; cp -r dv/mutants/equivalent $(@D)/equivalent; \
	  if (cd $(@D) && timeout $(EQUIV_TIMEOUT) eqy -f equivalent/$*.eqy -d proof > eqy.log 2>&1) \
	    && grep -q 'DONE (PASS' $(@D)/eqy.log; then echo "equivalent, ports proved equal by eqy" > $@; \
	  else echo "not judged, the proof of equivalence did not pass (see $(@D)/eqy.log)" > $@; fi; exit 0; fi; \
	$(MAKE) --no-print-directory test TESTS_ONLY=$$test RTL_DIR=$(@D)/rtl \
	  RUN_DIR=$(@D)/test BUILD=$(@D)/pre > $(@D)/test.log 2>&1 || true; \
	results="$$(cat $(@D)/test/$$test/*/status 2>/dev/null | sort -u | tr '\n' ' ')"; \
	case " $$results" in \
	  *" check "*|*" no-pass "*) echo "killed by $$test ($${results% })" > $@;; \
	  " pass ") echo "survived $$test" > $@;; \
	  *) echo "not judged, $$test gave $${results:-no result}" > $@;; esac

# formal proofs

FORMAL_JOBS := $(wildcard formal/*.sby)

# A job listed in the known failures is excused only by a counterexample,
# never by an error or an undecided proof.
formal:
	@$(call need_tool,sby)
	@$(call need_file,$(KNOWN_FAILING))
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "no formal jobs exist in formal/"; exit $(if $(FORMAL_REQUIRED),1,0); fi
	@mkdir -p build/formal
	@fail=0; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); start=$$(date +%s); \
	  if sby -f -d build/formal/$$name $$job > build/formal/$$name.log 2>&1 \
	     && grep -q "DONE (PASS" build/formal/$$name.log; then echo "PASS $$name in $$(( $$(date +%s) - start )) s"; \
	  elif grep -q "DONE (FAIL" build/formal/$$name.log && grep -Eq "^$$name[[:space:]]*#" $(KNOWN_FAILING); then \
	    echo "FAIL $$name (counterexample), known failing, see build/formal/$$name.log"; \
	  else echo "FAIL $$name: see build/formal/$$name.log"; fail=1; fi; \
	done; exit $$fail

# protocol models, outside CI, from the fragment in model/

ifeq ($(wildcard model/model.mk),)
model:
	@echo "error: model/model.mk is missing" >&2; exit 1
endif
