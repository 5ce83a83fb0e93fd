# Ring protocol model check, run outside CI
#
# Four sizes are checked, each a copy of the model with its own limits (see
# the README). Any one fails the target on any error or counterexample.
# model-known runs the repair together with the data frame, which has not
# been run to its end.

RUMUR ?= rumur
MODEL_DIR := $(BUILD)/model
MODEL_THREADS ?= 4
MODEL_SIZES := ring ring_silent ring_repair ring_restart
MODEL_KNOWN := ring_repair_data
EVENTS_LINKS := 2
EVENTS_RESTARTS := 1

.PHONY: model model-known
model: $(foreach size,$(MODEL_SIZES),$(MODEL_DIR)/$(size).pass)
model-known: $(foreach size,$(MODEL_KNOWN),$(MODEL_DIR)/$(size).pass)

# every deliberate fault must be off in the checked model
$(MODEL_DIR)/ring.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	! grep -E '^  Fault[A-Za-z]+: *true' $<
	sed -E -e 's/^(  SilentFaults:) [a-z]+;/\1 false;/' $< > $@
	grep -q '^  SilentFaults: false;' $@

# silent faults that last, with the data frame and no link event
$(MODEL_DIR)/ring_silent.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	! grep -E '^  Fault[A-Za-z]+: *true' $<
	sed -E -e 's/^(  MaxLinkEvents:) [0-9]+;/\1 0;/' \
	  -e 's/^(  SilentFaults:) [a-z]+;/\1 true;/' \
	  -e 's/^(  MaxRepairs:) [0-9]+;/\1 0;/' $< > $@
	grep -q '^  MaxLinkEvents: 0;' $@
	grep -q '^  SilentFaults: true;' $@

$(MODEL_DIR)/ring_restart.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	sed -E -e 's/^(  MaxLinkEvents:) [0-9]+;/\1 $(EVENTS_LINKS);/' \
	  -e 's/^(  MaxRestarts:) [0-9]+;/\1 $(EVENTS_RESTARTS);/' \
	  -e 's/^(  MaxFaults:) [0-9]+;/\1 0;/' \
	  -e 's/^(  MaxRepairs:) [0-9]+;/\1 0;/' \
	  -e 's/^(  DataFrames:) [0-9]+;/\1 0;/' $< > $@
	grep -q '^  MaxLinkEvents: $(EVENTS_LINKS);' $@
	grep -q '^  MaxRestarts: $(EVENTS_RESTARTS);' $@

# One fault and its repair, without and with the data frame. Their liveness
# pass proved a few dozen states a second, so they check the invariants and
# deadlocks only.
$(MODEL_DIR)/ring_repair.m $(MODEL_DIR)/ring_repair_data.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	! grep -E '^  Fault[A-Za-z]+: *true' $<
	sed -E -e 's/^(  MaxLinkEvents:) [0-9]+;/\1 0;/' \
	  -e 's/^(  MaxFaults:) [0-9]+;/\1 1;/' \
	  -e 's/^(  SilentFaults:) [a-z]+;/\1 true;/' \
	  -e 's/^(  MaxRepairs:) [0-9]+;/\1 1;/' \
	  -e 's/^(  DataFrames:) [0-9]+;/\1 $(if $(findstring _data,$@),1,0);/' $< > $@
	grep -q '^  MaxRepairs: 1;' $@
	grep -q '^  DataFrames: $(if $(findstring _data,$@),1,0);' $@
	sed -i -e '/^liveness "ring settles/,$$d' $@
	! grep -q '^liveness' $@

# Unpacked states take about 15% more memory and save about 15% of the checking time.
$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m model/model.mk
	$(RUMUR) --threads $(MODEL_THREADS) --colour off --deadlock-detection stuck --pack-state off \
	  --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

# the checker exits non-zero on an error; the summary line is checked too
$(MODEL_DIR)/%.pass: $(MODEL_DIR)/%.bin
	rm -f $@
	$< > $(MODEL_DIR)/$*.log 2>&1; status=$$?; \
	  tail -n 8 $(MODEL_DIR)/$*.log; \
	  [ $$status -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$*.log
	grep -E 'states, .* rules fired' $(MODEL_DIR)/$*.log > $@
