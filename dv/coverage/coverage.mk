# Line and branch coverage, included by the top Makefile after its test rules

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_CONFIG := dv/coverage/coverage.vlt
COV_POINTS := dv/coverage/lrs_cover_points.sv
COV_FLAGS = $(VL_FLAGS) --coverage-line --coverage-user $(COV_CONFIG)
COV_EXCLUSIONS := dv/coverage/exclusions
COV_REPORT := python3 dv/coverage/cov_report.py
VERILATOR_COVERAGE ?= verilator_coverage

COV_RTL_SOURCES := $(shell find rtl -type f 2>/dev/null) $(COV_CONFIG)

# The harness builds take the same extra make rules as the test builds, when there are any.
COV_TB_MAKEFLAGS = $(if $(wildcard dv/tb/vl_testbench.mk),-MAKEFLAGS -f -MAKEFLAGS $(CURDIR)/dv/tb/vl_testbench.mk)
COV_ERROR_LINE := '^\(\[[0-9]*\] \)\?%Error'

.PHONY: coverage coverage-runs

# unit testbenches, built apart from the normal test builds
cov_unit = $(call field,$(1),1)
cov_unit_runs = $(foreach seed,$(SEEDS),$(call cov_unit,$(1))_s$(seed))

define cov_unit_rule
$$(COV_DIR)/unit/$(call cov_unit,$(1))/sim: $$(COV_RTL_SOURCES) $$(wildcard dv/unit/$(call cov_unit,$(1))/*) \
	  $$(wildcard dv/model/* dv/formal/*) $(call field,$(1),2)
	@mkdir -p $$(dir $$@)
	@echo "coverage build $(call field,$(1),3)"
	@$$(VERILATOR) $$(COV_FLAGS) --timescale 1ns/1ps --top-module $(call field,$(1),3) -f $(call field,$(1),2) \
	  -Mdir $$(dir $$@) -o sim > $$(dir $$@)build.log 2>&1 || { tail -n 30 $$(dir $$@)build.log; exit 1; }
endef

# The coverage file is written under a temporary name and kept only when the run passes, so a
# failed run leaves no file behind and is run again next time.
define cov_unit_seed_rule
$$(COV_DIR)/runs/$(call cov_unit,$(1))_s$(2)/coverage.dat: $$(COV_DIR)/unit/$(call cov_unit,$(1))/sim
	@mkdir -p $$(dir $$@)
	@echo "coverage run $(call field,$(1),3) seed $(2)"
	@rm -f $$@ $$@.part
	@$$< +verilator+seed+$(2) +seed=$(2) +verilator+coverage+file+$$@.part > $$(dir $$@)sim.log 2>&1 \
	  && grep -q PASSED $$(dir $$@)sim.log && ! grep -q $$(COV_ERROR_LINE) $$(dir $$@)sim.log \
	  || { tail -n 30 $$(dir $$@)sim.log; echo "FAIL coverage run $(call field,$(1),3) seed $(2)"; exit 1; }
	@test -s $$@.part || { echo "FAIL coverage run $(call field,$(1),3) seed $(2) wrote no coverage file"; exit 1; }
	@mv $$@.part $$@
endef

$(foreach unit,$(UNIT_TESTS),$(eval $(call cov_unit_rule,$(unit))))
$(foreach unit,$(UNIT_TESTS),$(foreach seed,$(SEEDS),$(eval $(call cov_unit_seed_rule,$(unit),$(seed)))))

# top-level harnesses, with the test plan's cover points bound in
$(COV_DIR)/vl/tb_%/sim: $(TB_SOURCES) $(COV_CONFIG) $(COV_POINTS)
	@mkdir -p $(dir $@)
	@echo "coverage build tb_$*"
	@$(VERILATOR) $(COV_FLAGS) --timescale 1ns/1ps --top-module tb_$* $(TB_FILES) $(COV_POINTS) $(DPI_SRC) -LDFLAGS -lz \
	  $(COV_TB_MAKEFLAGS) \
	  -Mdir $(dir $@) -o sim > $(dir $@)build.log 2>&1 || { tail -n 30 $(dir $@)build.log; exit 1; }

# A run of a known-issue test that fails is reported and leaves a marker instead of a coverage
# file. Its coverage is then left out of the totals, and the summary says so.
define cov_top_rule
$$(COV_DIR)/runs/$(call run_name,$(1))/coverage.dat: $$(COV_DIR)/vl/$(call field,$(1),1)/sim $$(DPI_LIB)
	@mkdir -p $$(dir $$@)
	@echo "coverage run $(call run_name,$(1))"
	@rm -f $$@ $$@.part $$(dir $$@)known-issue-failed
	@$$< +TEST=$(call field,$(1),2) +RUN_DIR=$$(dir $$@) \
	  +verilator+seed+$(call field,$(1),3) +verilator+error+limit+100 \
	  $(if $(filter ri,$(call field,$(1),4)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$$@.part > $$(dir $$@)sim.log 2>&1 \
	  && grep -q PASSED $$(dir $$@)sim.log && ! grep -q $$(COV_ERROR_LINE) $$(dir $$@)sim.log \
	  && $$(PCAP_CHECK) $$(dir $$@) > $$(dir $$@)pcap.log 2>&1 \
	  && test -s $$@.part && mv $$@.part $$@ \
	  || { tail -n 30 $$(dir $$@)sim.log $$(dir $$@)pcap.log 2>/dev/null; \
	       $(if $(call known,$(1)),echo "KNOWN ISSUE coverage run $(call run_name,$(1)) fails"; \
	         rm -f $$@.part; touch $$(dir $$@)known-issue-failed $$@, \
	         echo "FAIL coverage run $(call run_name,$(1))"; exit 1); }
endef

$(foreach t,$(TOP_TESTS),$(eval $(call cov_top_rule,$(t))))

# merge and summary
COV_RUNS = $(foreach unit,$(UNIT_TESTS),$(call cov_unit_runs,$(unit))) \
	$(foreach t,$(TOP_TESTS),$(call run_name,$(t)))
COV_FILES = $(patsubst %,$(COV_DIR)/runs/%/coverage.dat,$(COV_RUNS))

coverage-runs: $(COV_FILES)

coverage: $(COV_FILES)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/summary.txt $(COV_DIR)/missed.txt
	@$(COV_REPORT) --runs $(COV_DIR)/runs $(COV_RUNS) --check-only
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat \
	  $$(for run in $(COV_RUNS); do test -f $(COV_DIR)/runs/$$run/known-issue-failed \
	    || echo $(COV_DIR)/runs/$$run/coverage.dat; done) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage merge"; exit 1; }
	@rm -rf $(COV_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; echo "FAIL coverage annotate"; exit 1; }
	@$(COV_REPORT) --runs $(COV_DIR)/runs $(COV_RUNS) --merged $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --rtl rtl --covers dv/coverage --min $(COV_MIN) \
	  --summary $(COV_DIR)/summary.txt --missed $(COV_DIR)/missed.txt
