# model checking of the link protocol, run outside CI

MODEL_MAKEFILE := $(lastword $(MAKEFILE_LIST))
MODEL_DIR := $(dir $(MODEL_MAKEFILE))
MODEL_BUILD := build/model
MODEL_NAMES := contain contain_live switch pipeline
MODEL_TIMEOUT := 300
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
  pipeline:FREE_AT_BOUNDARY_KEPT

.PHONY: model model-variants model-rumur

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

$(MODEL_BUILD)/contain_live.c: $(MODEL_DIR)contain.m $(MODEL_MAKEFILE) | model-rumur
	@mkdir -p $(MODEL_BUILD)
	sed $(foreach s,$(LIVE_SETTINGS),-e 's/^  $(word 1,$(subst :, ,$(s))): [a-z0-9]*;/  $(word 1,$(subst :, ,$(s))): $(word 2,$(subst :, ,$(s)));/') $< > $(MODEL_BUILD)/contain_live.m
	for s in $(LIVE_SETTINGS); do grep -q "^  $${s%%:*}: $${s#*:};" $(MODEL_BUILD)/contain_live.m || { echo "$$s not set"; exit 1; }; done
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(MODEL_BUILD)/contain_live.m

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	gcc $(MODEL_CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on any error, and a run cut by the timeout has no summary
$(MODEL_BUILD)/%.log: $(MODEL_BUILD)/%.bin
	timeout $(MODEL_TIMEOUT) $< > $@.tmp 2>&1 || { tail -n 40 $@.tmp; exit 1; }
	grep -q 'No error found' $@.tmp
	mv $@.tmp $@
	@grep -a 'states,' $@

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
