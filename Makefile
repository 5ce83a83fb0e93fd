# Lepel-RSW build and test

SHELL := /bin/bash
BUILD := build
RTL_F := rtl/lrs_switch.f
SEEDS ?= 1 2 3
PDK_ROOT ?= /opt/pdk

# elaboration and synthesis reports go under the build folder too
ELAB_LOG ?= $(BUILD)/elab/elab.log
SYNTH_DIR ?= $(BUILD)/synth

include tools/tools.mk
include model/model.mk
include dv/formal/formal.mk
include syn/pnr/checks.mk

VERILATOR ?= verilator
SLANG ?= slang
VL_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique

# Every Verilator build carries line coverage and cover points, so the test runs also give the
# coverage data and nothing is built or run twice.
COV_CONFIG := dv/coverage/coverage.vlt
COV_POINTS := dv/coverage/lrs_cover_points.sv
VL_COV_FLAGS := --coverage-line --coverage-user $(COV_CONFIG)
# the unit builds' share of dv/tb/vl_testbench.mk
VL_UNIT_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
VL_ERROR_LINE := '^\(\[[0-9]*\] \)\?%Error'

.PHONY: all lint test elab mutants test-unit test-vl test-top test-top-vl clean
all: lint elab test mutants

# lint: Verilator -Wall and slang on the shipped build, plain and as synthesis reads it
lint:
	$(VERILATOR) --lint-only -Wall --top-module lrs_switch rtl/lint.vlt -f $(RTL_F)
	$(SLANG) -q --top lrs_switch -f $(RTL_F)
	$(SLANG) -q --top lrs_switch -DSYNTHESIS -f $(RTL_F) $(SRAM_MODEL_FILES)

# Make starts prerequisites in order, so the long harness builds go first. The top-level runs
# follow further down.
test: $(BUILD)/vl/tb_ring/sim $(BUILD)/vl/tb_single/sim test-vl-ring test-header test-unit test-vl

field = $(word $(2),$(subst :, ,$(1)))

# unit testbenches: name, file list, top
UNIT_TESTS := \
	afifo:dv/unit/afifo/afifo.f:tb_afifo \
	mac:dv/unit/mac/tb_mac.f:tb_mac \
	fdb:dv/unit/fdb/tb_fdb.f:tb_fdb \
	qm:dv/unit/qm/qm.f:tb_qm \
	egress:dv/unit/egress/tb_egress.f:tb_egress \
	cls:dv/unit/cls/tb_cls.f:tb_cls \
	ring:dv/unit/ring/ring.f:tb_ring_engine \
	header:$(BUILD)/header/header.f:tb_header

define unit_seed_rule
test-unit-$(call field,$(1),1)-$(2):
	$$(call sim_test,$(call field,$(1),2),$(call field,$(1),3),$(2),$$(BUILD)/unit/$(call field,$(1),1)/seed$(2).log,+seed=$(2))
test-unit: test-unit-$(call field,$(1),1)-$(2)
test-unit-$(call field,$(1),1): test-unit-$(call field,$(1),1)-$(2)
endef

# A run keeps its coverage file only when it passes, so a failed run leaves none behind.
define unit_vl_rule
test-vl-$(call field,$(1),1):
	@mkdir -p $$(BUILD)/vl/$(call field,$(1),1)
	@echo "verilator $(call field,$(1),3)"
	@$$(VERILATOR) $$(VL_FLAGS) $$(VL_COV_FLAGS) --timescale 1ns/1ps --top-module $(call field,$(1),3) \
	  -f $(call field,$(1),2) $$(VL_UNIT_OPT) -Mdir $$(BUILD)/vl/$(call field,$(1),1) -o sim \
	  > $$(BUILD)/vl/$(call field,$(1),1)/build.log 2>&1 \
	  || { tail -n 30 $$(BUILD)/vl/$(call field,$(1),1)/build.log; exit 1; }
	@for seed in $$(SEEDS); do \
	  run=$$(BUILD)/vl/$(call field,$(1),1)/seed$$$$seed; \
	  rm -f $$$$run.dat $$$$run.dat.part; \
	  $$(BUILD)/vl/$(call field,$(1),1)/sim +verilator+seed+$$$$seed +seed=$$$$seed \
	    +verilator+coverage+file+$$$$run.dat.part > $$$$run.log 2>&1 \
	  && grep -q PASSED $$$$run.log && ! grep -q $$(VL_ERROR_LINE) $$$$run.log \
	  && test -s $$$$run.dat.part && mv $$$$run.dat.part $$$$run.dat \
	  || { tail -n 30 $$$$run.log; \
	       echo "FAIL verilator $(call field,$(1),3) seed $$$$seed"; exit 1; }; done
test-vl: test-vl-$(call field,$(1),1)
endef

$(foreach unit,$(UNIT_TESTS),$(foreach seed,$(SEEDS),$(eval $(call unit_seed_rule,$(unit),$(seed)))))
$(foreach unit,$(UNIT_TESTS),$(eval $(call unit_vl_rule,$(unit))))

# The header check pairs every define of the committed header with a package constant by name,
# and the committed header must be exactly what the generator writes from the package.
REG_HEADER ?= sw/lrs_regs.h
HEADER_CHECK := $(BUILD)/header
$(HEADER_CHECK)/header.f: $(REG_HEADER) rtl/pkg/lrs_regs_pkg.sv dv/unit/header/header.f \
	  dv/unit/header/header_map.py
	python3 dv/unit/header/header_map.py --header $(REG_HEADER) --out $(HEADER_CHECK)
$(foreach seed,$(SEEDS),test-unit-header-$(seed)) test-vl-header: $(HEADER_CHECK)/header.f

.PHONY: test-header
test-header:
	@mkdir -p $(HEADER_CHECK)
	python3 dv/scripts/gen_header.py --output $(HEADER_CHECK)/lrs_regs.h
	@diff -u $(REG_HEADER) $(HEADER_CHECK)/lrs_regs.h \
	  || { echo "FAIL $(REG_HEADER) is not what dv/scripts/gen_header.py writes"; exit 1; }

# Top-level tests come from the test list: harness, test, seeds, then the words "random-init" for
# a random start of every register and "known-issue" for a test that is known to fail. A known
# issue is run and reported but does not fail the target.
TOP_TESTS := $(shell awk '!/^\#/ && NF >= 3 { ri = "x"; ki = "x"; last = NF; \
	for (i = 3; i <= NF; i++) { if ($$i == "random-init") ri = "ri"; if ($$i == "known-issue") ki = "ki" } \
	for (i = 3; i <= NF; i++) if ($$i ~ /^[0-9]+$$/) print $$1 ":" $$2 ":" $$i ":" ri ":" ki }' \
	dv/tests/tests.list 2>/dev/null)
TB_FILES := -f $(RTL_F) -f dv/model/model.f -f dv/tb/tb.f
DPI_SRC := dv/tb/lrs_dpi.c
DPI_LIB := $(BUILD)/dpi/liblrs_dpi.so
PCAP_CHECK := python3 dv/scripts/check_pcaps.py

# The library is built when make first reaches the simulator runs. They all wait on it, so make
# moves on to the later goals and starts formal and the mutants early, which would otherwise start
# only once every test had been started.
$(DPI_LIB): $(DPI_SRC)
	@mkdir -p $(dir $@)
	gcc -O2 -shared -fPIC -o $@ $< -lz

run_name = $(call field,$(1),1)_$(call field,$(1),2)_s$(call field,$(1),3)$(if $(filter ri,$(call field,$(1),4)),_ri)
known = $(filter ki,$(call field,$(1),5))

define top_rule
run-top-$(call run_name,$(1)): $$(DPI_LIB)
	@mkdir -p $$(BUILD)/top/$(call run_name,$(1))
	$$(call sim_test,$$(RTL_F) -f dv/model/model.f -f dv/tb/tb.f -sv_lib $$(basename $$(DPI_LIB)),$(call field,$(1),1),$(call field,$(1),3),$$(BUILD)/top/$(call run_name,$(1))/sim.log,+TEST=$(call field,$(1),2) +RUN_DIR=$$(BUILD)/top/$(call run_name,$(1)) $(if $(filter ri,$(call field,$(1),4)),$$(SIM_RANDOM_INIT)))
	@$$(PCAP_CHECK) $$(BUILD)/top/$(call run_name,$(1)) > $$(BUILD)/top/$(call run_name,$(1))/pcap.log 2>&1 \
	  || { cat $$(BUILD)/top/$(call run_name,$(1))/pcap.log; echo "FAIL pcap check $(call run_name,$(1))"; exit 1; }

# The error limit lets a run go on past a failed assertion, so every error line fails it here.
# The coverage file is kept only when the run passes.
run-top-vl-$(call run_name,$(1)): $$(BUILD)/vl/$(call field,$(1),1)/sim
	@mkdir -p $$(BUILD)/top-vl/$(call run_name,$(1))
	@rm -f $$(addprefix $$(BUILD)/top-vl/$(call run_name,$(1))/,coverage.dat coverage.dat.part known-issue-failed)
	@echo "verilator $(call run_name,$(1))"
	@$$(BUILD)/vl/$(call field,$(1),1)/sim +TEST=$(call field,$(1),2) +RUN_DIR=$$(BUILD)/top-vl/$(call run_name,$(1)) \
	  +verilator+seed+$(call field,$(1),3) +verilator+error+limit+100 \
	  $(if $(filter ri,$(call field,$(1),4)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$$(BUILD)/top-vl/$(call run_name,$(1))/coverage.dat.part \
	  > $$(BUILD)/top-vl/$(call run_name,$(1))/sim.log 2>&1 \
	  && grep -q PASSED $$(BUILD)/top-vl/$(call run_name,$(1))/sim.log \
	  && ! grep -q $$(VL_ERROR_LINE) $$(BUILD)/top-vl/$(call run_name,$(1))/sim.log \
	  || { tail -n 30 $$(BUILD)/top-vl/$(call run_name,$(1))/sim.log; echo "FAIL verilator $(call run_name,$(1))"; exit 1; }
	@$$(PCAP_CHECK) $$(BUILD)/top-vl/$(call run_name,$(1)) > $$(BUILD)/top-vl/$(call run_name,$(1))/pcap.log 2>&1 \
	  || { cat $$(BUILD)/top-vl/$(call run_name,$(1))/pcap.log; echo "FAIL pcap check $(call run_name,$(1))"; exit 1; }
	@test -s $$(BUILD)/top-vl/$(call run_name,$(1))/coverage.dat.part \
	  || { echo "FAIL verilator $(call run_name,$(1)) wrote no coverage file"; exit 1; }
	@mv $$(BUILD)/top-vl/$(call run_name,$(1))/coverage.dat.part $$(BUILD)/top-vl/$(call run_name,$(1))/coverage.dat

ifeq ($(call known,$(1)),)
test-top-$(call run_name,$(1)): run-top-$(call run_name,$(1))
test-top-vl-$(call run_name,$(1)): run-top-vl-$(call run_name,$(1))
else
# The inner make finds the shared prerequisites built, so it never builds them a second time
# alongside the outer one. A failed Verilator run leaves a marker, and its coverage is left out.
test-top-$(call run_name,$(1)): $$(DPI_LIB)
	@$$(MAKE) --no-print-directory run-top-$(call run_name,$(1)) \
	  && echo "KNOWN ISSUE $(call run_name,$(1)) passes now" \
	  || echo "KNOWN ISSUE $(call run_name,$(1)) fails, as listed in the README"
test-top-vl-$(call run_name,$(1)): $$(BUILD)/vl/$(call field,$(1),1)/sim
	@$$(MAKE) --no-print-directory run-top-vl-$(call run_name,$(1)) \
	  && echo "KNOWN ISSUE verilator $(call run_name,$(1)) passes now" \
	  || { touch $$(BUILD)/top-vl/$(call run_name,$(1))/known-issue-failed; \
	       echo "KNOWN ISSUE verilator $(call run_name,$(1)) fails, as listed in the README"; }
endif
test-top: test-top-$(call run_name,$(1))
test-top-vl: test-top-vl-$(call run_name,$(1))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rule,$(t))))

# The test list is kept longest first, and each Verilator run stands beside its simulator run, so
# the long runs of both start early and the short ones fill the end.
test: $(foreach t,$(TOP_TESTS),test-top-vl-$(call run_name,$(t)) test-top-$(call run_name,$(t))) \
	test-top test-top-vl

# one Verilator build per harness
TB_SOURCES := $(DPI_SRC) $(shell cat $(RTL_F) dv/tb/tb.f dv/formal/top_checks.f dv/formal/ring_checks.f dv/model/model.f 2>/dev/null \
	  | grep -v '^[+-]') \
	$(wildcard dv/tests/*.svh dv/model/*.svh dv/tb/*.svh rtl/common/*.svh) dv/tb/vl_testbench.mk

# The test plan's cover points are bound into the harness builds and the ring engine's unit build.
$(BUILD)/vl/tb_%/sim: $(TB_SOURCES) $(COV_CONFIG) $(COV_POINTS)
	@mkdir -p $(dir $@)
	@echo "verilator build tb_$*"
	@$(VERILATOR) $(VL_FLAGS) $(VL_COV_FLAGS) --timescale 1ns/1ps --top-module tb_$* $(TB_FILES) $(COV_POINTS) \
	  $(DPI_SRC) -LDFLAGS -lz \
	  -MAKEFLAGS -f -MAKEFLAGS $(CURDIR)/dv/tb/vl_testbench.mk \
	  -Mdir $(dir $@) -o sim > $(dir $@)build.log 2>&1 || { tail -n 30 $(dir $@)build.log; exit 1; }

# one-line faults on copies of the RTL, and the proofs of the equivalent ones, side by side
.PHONY: mutants-run mutants-equiv
mutants: mutants-run mutants-equiv
mutants-run:
	dv/mutants/run.sh
mutants-equiv:
	dv/mutants/equiv/run.sh

clean:
	rm -rf $(BUILD)

# line and branch coverage over the Verilator test runs
include dv/coverage/coverage.mk
