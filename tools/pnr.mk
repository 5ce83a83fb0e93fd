# Layout with laypnr under the OpenROAD flow scripts, included by tools.mk

FLOW_HOME ?= /opt/orfs/flow
LAYPNR_EXE ?= /usr/local/bin/laypnr
PNR_CONFIG ?= syn/pnr/config.mk
PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4
PNR_LOG = $(PNR_DIR)/pnr.log
PNR_RESULTS = $(PNR_DIR)/results/ihp-sg13g2/$(SYNTH_TOP)/base

# The netlist and SDC are put in place of the flow's own synthesis, and -o keeps make from
# redoing that step.
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)) \
	OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) PDK_ROOT=$(PDK_ROOT) \
	SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(SYNTH_TOP).v) \
	-o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc

.PHONY: pnr pnr-flow pnr-report
# The PDK's DRC and LVS of the whole die did not finish on an 8-core machine with 23 GB, so
# make pnr checks one window of the die with the DRC, and pnr-drc and pnr-lvs run apart.
# The report takes their results where the layout folder holds them.
pnr: synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-drc-window; $(MAKE) --no-print-directory pnr-report

pnr-flow:
	@test -f $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "pnr: no netlist in $(SYNTH_DIR)"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp $(SYNTH_DIR)/$(SYNTH_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: $(SYNTH_TOP) on $(PNR_CORES) cores, log in $(PNR_LOG)"
	@start=$$(date +%s); \
	  $(PNR_FLOW) finish $(abspath $(PNR_DIR))/objects/ihp-sg13g2/$(SYNTH_TOP)/base/6_final_concat.cdl \
	    > $(PNR_LOG) 2>&1; status=$$?; \
	  echo "flow $$(( $$(date +%s) - start )) s, exit $$status" > $(PNR_DIR)/runtime.txt; \
	  cat $(PNR_DIR)/runtime.txt; \
	  if [ $$status -ne 0 ]; then tail -n 30 $(PNR_LOG); echo "pnr: FAIL (exit $$status)"; exit 1; fi

# summary of the flow's reports, DRC and LVS
PNR_CLOCKS ?= $(SYNTH_CLOCKS)
pnr-report:
	@python3 tools/pnr_summary.py --reports $(PNR_DIR)/reports/ihp-sg13g2/$(SYNTH_TOP)/base \
	  --logs $(PNR_DIR)/logs/ihp-sg13g2/$(SYNTH_TOP)/base --runtime $(PNR_DIR)/runtime.txt \
	  --drc $(PNR_DIR)/drc --lvs-log $(PNR_DIR)/lvs/lvs.log \
	  --lvs-status $(PNR_DIR)/lvs/status.txt --drc-window $(PNR_DIR)/drc_window/result.txt \
	  --corner slow --corner fast \
	  $(addprefix --clock ,$(PNR_CLOCKS)) --output $(PNR_DIR)/summary.txt \
	  --title "layout of $(SYNTH_TOP), $$(date -u '+%Y-%m-%d %H:%M UTC'), commit $$(git rev-parse --short HEAD 2>/dev/null || echo none)"
