# Netlist sign-off with eqcheck and poppy, included by tools.mk

SIGNOFF_DIR ?= $(BUILD)/signoff
SYNTH_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v

# The layout flow writes the routed netlist into its results folder.
PNR_NETLIST ?= $(or $(PNR_RESULTS),$(BUILD)/pnr/results/ihp-sg13g2/$(SYNTH_TOP)/base)/6_final.v

.PHONY: signoff signoff-pnr equiv equiv-pnr gls gls-pnr gls-reset gls-reset-rtl gls-reset-pnr
signoff: equiv gls gls-reset
signoff-pnr: equiv-pnr gls-pnr gls-reset-pnr

# synthesized netlist
# The netlist is built again when the RTL, the file list or the SDC is newer, so a proof or a
# gate-level run never takes a netlist of older RTL.
SYNTH_SOURCES := $(SYNTH_FILELIST) $(SYNTH_SDC) $(shell grep -v '^[+-]' $(SYNTH_FILELIST) 2>/dev/null) \
	$(wildcard rtl/common/*.svh)

$(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec &: $(SYNTH_SOURCES)
	@$(MAKE) --no-print-directory synth

# equivalence
# The reference is the RTL as synthesis reads it, with the SRAM macros as boxes from their
# Liberty files, so they are compared at their pins. The job runs in a real folder with its
# inputs one folder below, because eqcheck refuses symbolic links and inputs in its working
# folder. With several clocks the control rule has to be off, so glitches and crossings are
# not judged here. The stages of the synthesis run guide the search for both netlists.
EQ_DIR ?= $(SIGNOFF_DIR)/equiv
EQ_THREADS ?= 2
EQ_BUDGET_S ?= 1800
EQ_CLOCKS ?= clk_i rmii_ref_clk_i[0] rmii_ref_clk_i[1] rmii_ref_clk_i[2] rmii_ref_clk_i[3]
EQ_REF = $(GATESYN) ref --top $(SYNTH_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) -D SYNTHESIS \
	-f $(SYNTH_FILELIST)

comma := ,
empty :=
space := $(empty) $(empty)
quote_list = [$(subst $(space),$(comma)$(space),$(strip $(foreach item,$(1),'$(item)')))]

# $(call eq_job,NAME,NETLIST)
define eq_job
	@test -f $(2) || { echo "equiv $(1): no netlist at $(2)"; exit 1; }
	@test -f $(SYNTH_STAGES)/hints.lec || { echo "equiv $(1): no stages in $(SYNTH_STAGES)"; exit 1; }
	@rm -rf $(EQ_DIR)/$(1)
	@mkdir -p $(EQ_DIR)/$(1)/in
	@$(EQ_REF) -o $(EQ_DIR)/$(1)/in/ref.v --findings $(EQ_DIR)/$(1)/ref_findings.txt \
	  > $(EQ_DIR)/$(1)/ref.log 2>&1 || { cat $(EQ_DIR)/$(1)/ref.log; echo "equiv $(1): FAIL (no reference)"; exit 1; }
	@! grep -q '^stop' $(EQ_DIR)/$(1)/ref_findings.txt \
	  || { grep '^stop' $(EQ_DIR)/$(1)/ref_findings.txt; echo "equiv $(1): FAIL (no reference)"; exit 1; }
	@cp $(2) $(EQ_DIR)/$(1)/in/netlist.v
	@cp -r $(SYNTH_STAGES) $(EQ_DIR)/$(1)/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: $(SYNTH_TOP)"; \
	   echo "verilog_design2_top: $(SYNTH_TOP)"; \
	   echo "liberty_files: $(call quote_list,$(abspath $(SYNTH_LIBS)))"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: $(call quote_list,$(EQ_CLOCKS))"; \
	   echo "control_rule: off"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(EQ_DIR)/$(1)/job.yaml
	@echo "equiv $(1): $(2) against the RTL, log in $(EQ_DIR)/$(1)"
	@cd -P $(EQ_DIR)/$(1) && start=$$(date +%s); \
	  $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  echo "equiv $(1): exit $$status after $$(( $$(date +%s) - start )) s" | tee result.txt; \
	  grep -h 'Verdict:' run.log | tail -n 1 | tee -a result.txt; \
	  if [ $$status -ne 0 ]; then tail -n 30 run.log; echo "equiv $(1): FAIL"; exit 1; fi
	@echo "equiv $(1): PASS"
endef

equiv: $(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec
	$(call eq_job,synth,$(SYNTH_NETLIST))

equiv-pnr: $(SYNTH_STAGES)/hints.lec
	$(call eq_job,pnr,$(PNR_NETLIST))

# gate-level simulation
# The netlist runs in four states from X, with the kit's cell models and no timing. The SRAM
# models are read in their behavioral form, without timing checks.
GLS_MODELS = $(STDCELL_DIR)/verilog/sg13g2_udp.v $(STDCELL_DIR)/verilog/sg13g2_stdcell.v \
	$(SRAM_MODEL_FILES)
GLS_FLAGS = -nospecify +define+FUNCTIONAL
GLS_TB_FILES = dv/gls/packages.f -f dv/model/model.f -f dv/tb/tb.f -sv_lib $(basename $(DPI_LIB))
GLS_TESTS ?= smoke learn_forward core_reset random_single
GLS_SEED ?= 1

# $(call gls_tests,NAME,NETLIST)
define gls_tests
	@test -f $(2) || { echo "gls $(1): no netlist at $(2)"; exit 1; }
	@$(MAKE) --no-print-directory -s $(DPI_LIB)
	@for test in $(GLS_TESTS); do \
	  $(MAKE) --no-print-directory gls-run GLS_NAME=$(1) GLS_NETLIST=$(2) GLS_TEST=$$test || exit 1; done
endef

.PHONY: gls-run
gls-run:
	$(call sim_test,$(GLS_TB_FILES),tb_single,$(GLS_SEED),$(SIGNOFF_DIR)/gls-$(GLS_NAME)/$(GLS_TEST)/sim.log,$(GLS_FLAGS) $(GLS_MODELS) $(GLS_NETLIST) +TEST=$(GLS_TEST) +RUN_DIR=$(SIGNOFF_DIR)/gls-$(GLS_NAME)/$(GLS_TEST))
	@$(PCAP_CHECK) $(SIGNOFF_DIR)/gls-$(GLS_NAME)/$(GLS_TEST) > $(SIGNOFF_DIR)/gls-$(GLS_NAME)/$(GLS_TEST)/pcap.log 2>&1 \
	  || { cat $(SIGNOFF_DIR)/gls-$(GLS_NAME)/$(GLS_TEST)/pcap.log; echo "FAIL pcap check gls $(GLS_TEST)"; exit 1; }
	@echo "gls $(GLS_NAME) $(GLS_TEST): PASS"

gls: $(SYNTH_NETLIST)
	$(call gls_tests,synth,$(SYNTH_NETLIST))

gls-pnr:
	$(call gls_tests,pnr,$(PNR_NETLIST))

# power-up from X
# No random start is given, so every register without a reset starts at X. Each netlist runs
# once with every link up and once with every link down.
# $(call reset_runs,NAME,FILELIST,EXTRA FILES)
define reset_runs
	$(call sim_test,$(2),tb_reset_x,1,$(SIGNOFF_DIR)/reset-$(1)/links_up.log,$(3))
	$(call sim_test,$(2),tb_reset_x,1,$(SIGNOFF_DIR)/reset-$(1)/links_down.log,$(3) +LINK_DOWN)
	@echo "gls-reset $(1): PASS"
endef

gls-reset-rtl:
	$(call reset_runs,rtl,$(RTL_F) -f dv/gls/reset.f)

gls-reset: $(SYNTH_NETLIST)
	$(call reset_runs,synth,dv/gls/reset.f,$(GLS_FLAGS) $(GLS_MODELS) $(SYNTH_NETLIST))

gls-reset-pnr:
	@test -f $(PNR_NETLIST) || { echo "gls-reset-pnr: no netlist at $(PNR_NETLIST)"; exit 1; }
	$(call reset_runs,pnr,dv/gls/reset.f,$(GLS_FLAGS) $(GLS_MODELS) $(PNR_NETLIST))
