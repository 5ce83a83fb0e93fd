# Ring protocol model check, run outside CI
#
# Two sizes are checked: the model as written (one link event, one fault,
# the data frame) and a copy with two link events and a manager restart,
# no fault and no data frame. Either one fails the target on any error or
# counterexample.

RUMUR ?= rumur
MODEL_DIR := $(BUILD)/model
MODEL_THREADS ?= 4
MODEL_SIZES := ring ring_restart
EVENTS_LINKS := 2
EVENTS_RESTARTS := 1

.PHONY: model
model: $(foreach size,$(MODEL_SIZES),$(MODEL_DIR)/$(size).pass)

# every deliberate fault must be off in the checked model
$(MODEL_DIR)/ring.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	! grep -E '^  Fault[A-Za-z]+: *true' $<
	cp $< $@

$(MODEL_DIR)/ring_restart.m: model/ring.m
	@mkdir -p $(MODEL_DIR)
	sed -E -e 's/^(  MaxLinkEvents:) [0-9]+;/\1 $(EVENTS_LINKS);/' \
	  -e 's/^(  MaxRestarts:) [0-9]+;/\1 $(EVENTS_RESTARTS);/' \
	  -e 's/^(  MaxFaults:) [0-9]+;/\1 0;/' \
	  -e 's/^(  DataFrames:) [0-9]+;/\1 0;/' $< > $@
	grep -q '^  MaxLinkEvents: $(EVENTS_LINKS);' $@
	grep -q '^  MaxRestarts: $(EVENTS_RESTARTS);' $@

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
