# Team tool commands, included by the top Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# simulator
POPPY_THREADS ?= 1
POPPY_BUILD_THREADS ?= 2
POPPY_SIM = $(POPPY) sim --threads $(POPPY_THREADS) --build-threads $(POPPY_BUILD_THREADS) \
	--timescale 1ns/1ps

# One test: $(call sim_test,FILELIST,TOP,SEED,LOG[,EXTRA ARGS])
# The simulator exits 1 on $error, $fatal or a failed assertion. The log must also hold the
# testbench's PASSED line, so a run that stops early without an error still fails.
define sim_test
	@mkdir -p $(dir $(4))
	@echo "sim $(2) seed $(3)"
	@$(POPPY_SIM) -f $(1) --top $(2) --seed $(3) $(5) > $(4) 2>&1; status=$$?; \
	  if [ $$status -ne 0 ]; then tail -n 30 $(4); echo "FAIL $(2) seed $(3) (exit $$status)"; exit 1; fi; \
	  if ! grep -q 'PASSED' $(4); then tail -n 30 $(4); echo "FAIL $(2) seed $(3) (no PASSED line)"; exit 1; fi
endef

# elaboration lint
# PDK_ROOT comes from the environment. The SRAM models are read as trusted files so that
# the macros elaborate, and they are not judged by the rules.
ELAB_TOP ?= lrs_switch
ELAB_FILELIST ?= rtl/lrs_switch.f
ELAB_LOG ?= build/elab/elab.log
SRAM_MODEL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS = RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist \
	RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist \
	RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_1P_core_behavioral_bm_bist RM_IHPSG13_1P_core_behavioral
SRAM_MODEL_FILES = $(patsubst %,$(SRAM_MODEL_DIR)/%.v,$(SRAM_MODELS))
GATESYN_LINT = $(GATESYN) lint --top $(ELAB_TOP) --rules chip --no-latches \
	$(addprefix --ours ,$(SRAM_MODEL_FILES)) -f $(ELAB_FILELIST)

# Any warning or error line is a finding, as is a nonzero exit (1 for a fault, 2 or more for
# no verdict).
.PHONY: elab
elab:
	@test -n "$(PDK_ROOT)" || { echo "elab: PDK_ROOT is not set"; exit 1; }
	@for f in $(SRAM_MODEL_FILES) $(ELAB_FILELIST); do \
	  test -f $$f || { echo "elab: missing $$f"; exit 1; }; done
	@mkdir -p $(dir $(ELAB_LOG))
	@$(GATESYN_LINT) > $(ELAB_LOG) 2>&1; status=$$?; cat $(ELAB_LOG); \
	  if [ $$status -ne 0 ]; then echo "elab: FAIL (exit $$status)"; exit 1; fi; \
	  if grep -E '^(Warning|ERROR|Error)' $(ELAB_LOG) > /dev/null; then \
	    echo "elab: FAIL (findings above)"; exit 1; fi; \
	  echo "elab: PASS"

# synthesis at the slow corner
# The standard-cell Liberty file comes first because the first library sets the units. Every
# SRAM macro that the RAM wrapper can pick is read, used or not. The technology LEF gives the
# wires, so no wire load model is taken. Negative slack is printed but does not fail the target.
SYNTH_TOP ?= lrs_switch
SYNTH_FILELIST ?= rtl/lrs_switch.f
SYNTH_SDC ?= syn/lrs_switch.sdc
SYNTH_DIR ?= build/synth
SYNTH_THREADS ?= 2
SYNTH_RESETS ?= rst_ni rmii_rst_ni
SYNTH_CLOCKS ?= clk_core clk_rmii0 clk_rmii1 clk_rmii2 clk_rmii3
SYNTH_GOAL ?= balanced
SYNTH_STAGES ?= $(SYNTH_DIR)/stages
SYNTH_CORNER = slow_1p08V_125C
SYNTH_LOG = $(SYNTH_DIR)/synth.log
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist \
	RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_8192x32_c4
SYNTH_LIBS = $(STDCELL_DIR)/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib \
	$(patsubst %,$(SRAM_DIR)/lib/%_$(SYNTH_CORNER).lib,$(SRAM_MACROS))
SYNTH_LEFS = $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef \
	$(patsubst %,$(SRAM_DIR)/lef/%.lef,$(SRAM_MACROS))
GATESYN_SYNTH = $(GATESYN) tools/synth.tcl -top $(SYNTH_TOP) -filelist $(SYNTH_FILELIST) \
	-sdc $(SYNTH_SDC) -out $(SYNTH_DIR) -threads $(SYNTH_THREADS) -goal $(SYNTH_GOAL) -stages $(SYNTH_STAGES) -define SYNTHESIS \
	$(addprefix -reset ,$(SYNTH_RESETS)) $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS))

# Earlier reports are removed first, so a report that this run did not write is missing.
.PHONY: synth
synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@for f in $(SYNTH_LIBS) $(SYNTH_LEFS) $(SYNTH_FILELIST) $(SYNTH_SDC); do \
	  test -f $$f || { echo "synth: missing $$f"; exit 1; }; done
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/clocks.txt $(SYNTH_DIR)/summary.txt \
	  $(SYNTH_DIR)/$(SYNTH_TOP).v $(SYNTH_LOG)
	@echo "synth: $(SYNTH_TOP) at the slow corner, log in $(SYNTH_LOG)"
	@$(GATESYN_SYNTH) > $(SYNTH_LOG) 2>&1; status=$$?; \
	  if [ $$status -ne 0 ]; then tail -n 30 $(SYNTH_LOG); echo "synth: FAIL (exit $$status)"; exit 1; fi
	@python3 tools/synth_summary.py --folder $(SYNTH_DIR) --log $(SYNTH_LOG) --top $(SYNTH_TOP) \
	  --corner "$(SYNTH_CORNER), goal $(SYNTH_GOAL)" --date "$$(date -u '+%Y-%m-%d %H:%M UTC')" \
	  --rtl "commit $$(git rev-parse --short HEAD 2>/dev/null || echo none)$$(test -z "$$(git status --porcelain -- rtl 2>/dev/null)" || echo ' with uncommitted RTL changes'), rtl/ sha256 $$(find rtl -type f | LC_ALL=C sort | xargs cat | sha256sum | cut -c1-12)" \
	  $(addprefix --clock ,$(SYNTH_CLOCKS)) --output $(SYNTH_DIR)/summary.txt

# random two-state start of every register of the switch, for the random-init test runs
SIM_RANDOM_INIT = --two-state=random:7 --two-state-module lrs_switch
include tools/signoff.mk

# layout
include tools/pnr.mk
