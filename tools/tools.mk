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

# One test: $(call poppy_test,FILELIST,TOP,SEED,LOG[,EXTRA ARGS])
# The simulator exits 1 on $error, $fatal or a failed assertion. The log must also hold the
# testbench's PASSED line, so a run that stops early without an error still fails.
define poppy_test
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
