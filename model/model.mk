# Ring protocol model check, run outside CI
#
# Each size is a copy of the model with its own limits (see the README), and
# any size fails the target on any error or counterexample. model-known runs
# the repair together with the data frame, which has not been run to its end.

RUMUR ?= rumur
MODEL_DIR := $(BUILD)/model
MODEL_THREADS ?= 2
repair_sizes := ring_repair_oneway0 ring_repair_link0 \
  ring_repair_oneway1_end0 ring_repair_oneway1_end1 ring_repair_link1 \
  ring_repair_oneway2 ring_repair_link2
MODEL_SIZES := ring ring_outage ring_silent_oneway ring_silent_link $(repair_sizes) \
  ring_restart ring_client ring_close_report ring_close_data
MODEL_KNOWN := ring_repair_data

# limits of each size, as constant=value over those in model/ring.m
size_ring := SilentFaults=false
size_ring_outage := MaxLinkEvents=0 MaxFaults=5 SilentFaults=false
size_ring_silent_oneway := MaxLinkEvents=0 FrameLosses=false SilentLinks=false
size_ring_silent_link := MaxLinkEvents=0 FrameLosses=false OneWayFaults=false
# One silent fault falls on one link, so the three sizes of each repair
# together cover a fault on any link.
repair_oneway := MaxLinkEvents=0 FrameLosses=false SilentLinks=false MaxRepairs=1 DataFrames=0
repair_link := MaxLinkEvents=0 FrameLosses=false OneWayFaults=false MaxRepairs=1 DataFrames=0
$(foreach link,0 2,$(eval size_ring_repair_oneway$(link) := $(repair_oneway) SilentLink=$(link)))
$(foreach link,0 1 2,$(eval size_ring_repair_link$(link) := $(repair_link) SilentLink=$(link)))
# A one-way fault on link 1 is split again by the end that hears nothing.
$(foreach end,0 1,$(eval size_ring_repair_oneway1_end$(end) := \
  $(repair_oneway) SilentLink=1 DeafEnd=$(end)))
size_ring_repair_data := MaxLinkEvents=0 FrameLosses=false MaxRepairs=1
size_ring_restart := MaxLinkEvents=2 MaxRestarts=1 MaxFaults=0 DataFrames=0
size_ring_client := MaxClientRestarts=2 SilentFaults=false DataFrames=0
size_ring_close_report := MaxLinkEvents=0 ReturnedLink=0 SilentLink=0 FrameLosses=false \
  SilentLinks=false MaxRepairs=1 DataFrames=0 ReportRepeats=2
size_ring_close_data := MaxLinkEvents=0 ReturnedLink=0 MaxFaults=0 SilentFaults=false

# Their liveness pass proved a few hundred states a second, or took the size
# past five minutes, so these check the invariants and deadlocks only.
no_liveness := $(repair_sizes) ring_repair_data ring_restart ring_close_report ring_close_data
comma := ,

.PHONY: model model-known model-fault
.PRECIOUS: $(MODEL_DIR)/%.m
model: $(foreach size,$(MODEL_SIZES),$(MODEL_DIR)/$(size).pass)
model-known: $(foreach size,$(MODEL_KNOWN),$(MODEL_DIR)/$(size).pass)

# apply_limits(file, settings)
define apply_limits
for setting in $(2); do \
  name=$${setting%%=*}; value=$${setting#*=}; \
  sed -i -E "s/^(  $$name:) [a-z0-9]+;/\1 $$value;/" $(1); \
  grep -q "^  $$name: $$value;" $(1) || { echo "no constant $$setting"; exit 1; }; \
done
endef

# every deliberate fault must be off in a checked size
$(MODEL_DIR)/%.m: model/ring.m model/model.mk
	@mkdir -p $(MODEL_DIR)
	@test -n "$(size_$*)" || { echo "no size $*"; exit 1; }
	! grep -E '^  Fault[A-Za-z]+: *true' $<
	cp $< $@.tmp
	@$(call apply_limits,$@.tmp,$(size_$*))
	$(if $(filter $*,$(no_liveness)),sed -i -e '/^liveness "ring settles/$(comma)$$d' $@.tmp)
	$(if $(filter $*,$(no_liveness)),! grep -q '^liveness' $@.tmp)
	mv $@.tmp $@

# Unpacked states take about 15% more memory and save about 15% of the checking time.
$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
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

# A deliberate fault at the limits given, for example
#   make model-fault MODEL_FAULT=FaultLossOpens MODEL_FAULT_LIMITS="MaxLinkEvents=0 MaxFaults=3 SilentFaults=false"
# It passes only if the checker reports an error trace or a liveness
# violation within the time limit, and the log names the property that failed.
MODEL_FAULT_TIMEOUT ?= 300
MODEL_FAULT_DIR := $(MODEL_DIR)/fault/$(MODEL_FAULT)

model-fault:
	@test -n "$(MODEL_FAULT)" || { echo "MODEL_FAULT is not set"; exit 1; }
	@mkdir -p $(MODEL_FAULT_DIR)
	grep -q -E '^  $(MODEL_FAULT): false;' model/ring.m
	sed -E 's/^(  $(MODEL_FAULT):) false;/\1 true;/' model/ring.m > $(MODEL_FAULT_DIR)/ring.m
	@$(call apply_limits,$(MODEL_FAULT_DIR)/ring.m,$(MODEL_FAULT_LIMITS))
	$(RUMUR) --threads $(MODEL_THREADS) --colour off --deadlock-detection stuck --pack-state off \
	  --output $(MODEL_FAULT_DIR)/ring.c $(MODEL_FAULT_DIR)/ring.m
	$(CC) -std=gnu11 -O2 -mcx16 -o $(MODEL_FAULT_DIR)/ring.bin $(MODEL_FAULT_DIR)/ring.c -lpthread
	timeout $(MODEL_FAULT_TIMEOUT) $(MODEL_FAULT_DIR)/ring.bin > $(MODEL_FAULT_DIR)/ring.log 2>&1; \
	  echo "exit status $$?" >> $(MODEL_FAULT_DIR)/ring.log; true
	tail -n 4 $(MODEL_FAULT_DIR)/ring.log
	grep -q -E 'The following is the error trace|liveness property .* violated' $(MODEL_FAULT_DIR)/ring.log
	grep -A 2 'The following is the error trace' $(MODEL_FAULT_DIR)/ring.log | tail -n 1
	grep -E 'liveness property .* violated' $(MODEL_FAULT_DIR)/ring.log || true
