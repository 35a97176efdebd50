# model checking of the link protocol and the persistence-domain controller, run outside CI

MODEL_MAKEFILE := $(lastword $(MAKEFILE_LIST))
MODEL_DIR := $(dir $(MODEL_MAKEFILE))
MODEL_BUILD := build/model
MODEL_NAMES := contain contain_live switch pipeline pdc_message pdc_message_normal pdc_pipeline
MODEL_TIMEOUT := 300
MODEL_LONG_TIMEOUT := 1200
MODEL_THREADS ?= 2
MODEL_CFLAGS := -O2 -mcx16
RUMUR ?= rumur

# the verifier takes its thread count from the generating host unless told, and
# unpacked states cost some memory but about a fifth less time
RUMUR_FLAGS := --deadlock-detection stuck --threads $(MODEL_THREADS) --pack-state off

# each rule choice, set false in a copy, must give a counterexample
MODEL_VARIANTS := contain:FENCE_BY_DELIVERY contain:SYNC_RESTART contain:EPISODES \
  contain:FREEZE_GRANT switch:MARKER_ALIGNED switch:GRANT_UNTIL_ANNOUNCED \
  switch:REQUEST_NUMBERED switch:MARKER_ANNOUNCES pipeline:FENCE_WAITS_FOR_WRITES \
  pipeline:FREE_AT_BOUNDARY_KEPT pdc_message:RELEASED_ONLY \
  pdc_message:SUPERSEDE_WHEN_YOUNGER_ISSUED pdc_message:SUPERSEDE_ONLY_IF_ISSUED \
  pdc_message:FAIL_ALL_WAITING pdc_message:DISCARD_FAILS_FLUSHES pdc_message:DISCARD_CLAMPS_MARKS \
  pdc_message:PROTECT_WITHIN_CAPACITY pdc_message:PF_RETRY_CAP pdc_message:UNPROTECTED_IN_POWER_FAIL \
  pdc_message:PF_OVER_CAPACITY_WAITS pdc_pipeline:MISS_MARK pdc_pipeline:DISCARD_QUIET \
  pdc_pipeline:COMMIT_COPIES_UPDATED pdc_pipeline:HIT_HOLD pdc_pipeline:CLAMP_INTAKE_MARKS

.PHONY: model model-variants model-rumur model-liveness-full

model: $(addprefix $(MODEL_BUILD)/,$(addsuffix .log,$(MODEL_NAMES)))

model-rumur:
	@command -v $(RUMUR) > /dev/null || { echo "error: $(RUMUR) not found, install the Debian package rumur" >&2; exit 1; }

$(MODEL_BUILD)/%.c: $(MODEL_DIR)%.m $(MODEL_MAKEFILE) | model-rumur
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# The liveness pass of the verifier runs on one thread and takes longer than the
# search, so liveness runs on one class with no limit change, and the full
# configuration checks safety and deadlock.
LIVE_SETTINGS := CLASSES:1 MAX_REPARTITIONS:0 CHECK_LIVENESS:true
FULL_LIVE_SETTINGS := CHECK_LIVENESS:true

# constants NAME:VALUE, source, copy
define set_constants
sed $(foreach s,$(1),-e 's/^  $(word 1,$(subst :, ,$(s))): [a-z0-9]*;/  $(word 1,$(subst :, ,$(s))): $(word 2,$(subst :, ,$(s)));/') $(2) > $(3)
for s in $(1); do grep -q "^  $${s%%:*}: $${s#*:};" $(3) || { echo "$$s not set"; exit 1; }; done
endef

$(MODEL_BUILD)/contain_live.c: $(MODEL_DIR)contain.m $(MODEL_MAKEFILE) | model-rumur
	@mkdir -p $(MODEL_BUILD)
	$(call set_constants,$(LIVE_SETTINGS),$<,$(MODEL_BUILD)/contain_live.m)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(MODEL_BUILD)/contain_live.m

$(MODEL_BUILD)/contain_full_live.c: $(MODEL_DIR)contain.m $(MODEL_MAKEFILE) | model-rumur
	@mkdir -p $(MODEL_BUILD)
	$(call set_constants,$(FULL_LIVE_SETTINGS),$<,$(MODEL_BUILD)/contain_full_live.m)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(MODEL_BUILD)/contain_full_live.m

# A power failure can end every run, so it would hide a hang of normal operation
# from the deadlock check. The controller's message model therefore also runs without one.
$(MODEL_BUILD)/pdc_message_normal.c: $(MODEL_DIR)pdc_message.m $(MODEL_MAKEFILE) | model-rumur
	@mkdir -p $(MODEL_BUILD)
	$(call set_constants,POWER_FAIL:false,$<,$(MODEL_BUILD)/pdc_message_normal.m)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(MODEL_BUILD)/pdc_message_normal.m

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	gcc $(MODEL_CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error, and a run cut by the timeout has no summary
$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin
	timeout $(MODEL_TIMEOUT) $< > $@.tmp 2>&1 || { tail -n 40 $@.tmp; exit 1; }
	grep -q 'No error found' $@.tmp
	mv $@.tmp $@
	@grep -a 'states,' $@

# liveness of the containment model at full size, beyond the time limit of make model
model-liveness-full: $(MODEL_BUILD)/contain_full_live.bin
	timeout $(MODEL_LONG_TIMEOUT) $< > $(MODEL_BUILD)/contain_full_live.log 2>&1 || { tail -n 40 $(MODEL_BUILD)/contain_full_live.log; exit 1; }
	grep -q 'No error found' $(MODEL_BUILD)/contain_full_live.log
	@grep -a 'states,' $(MODEL_BUILD)/contain_full_live.log

model-variants: model-rumur
	@mkdir -p $(MODEL_BUILD)
	@for v in $(MODEL_VARIANTS); do \
	  m=$${v%%:*}; c=$${v#*:}; out=$(MODEL_BUILD)/$$m-$$c; \
	  sed "s/^  $$c: true;/  $$c: false;/" $(MODEL_DIR)$$m.m > $$out.m; \
	  cmp -s $(MODEL_DIR)$$m.m $$out.m && { echo "$$v: constant not found"; exit 1; }; \
	  $(RUMUR) $(RUMUR_FLAGS) --output $$out.c $$out.m || exit 1; \
	  gcc $(MODEL_CFLAGS) -o $$out.bin $$out.c -lpthread || exit 1; \
	  rc=0; timeout $(MODEL_TIMEOUT) $$out.bin > $$out.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 124 ] || ! grep -qa 'error(s) found' $$out.log; then echo "$$v: no counterexample"; exit 1; fi; \
	  echo "$$v: $$(grep -a -m1 'failed\|violated\|deadlock' $$out.log | sed 's/^[[:space:]]*//')"; \
	done
