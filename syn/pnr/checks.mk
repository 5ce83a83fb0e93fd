# DRC and LVS of the routed layout with the PDK's KLayout decks

PDK_KLAYOUT = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
PNR_GDS = $(PNR_RESULTS)/6_final.gds
PNR_CDL = $(PNR_DIR)/objects/ihp-sg13g2/$(SYNTH_TOP)/base/6_final_concat.cdl
PNR_DRC_PARTS ?= 3

.PHONY: pnr-drc pnr-lvs
# The density rules run beside the parts of the deck, on one thread, to stay within the cores
# of the layout step.
pnr-drc:
	@test -f $(PNR_GDS) || { echo "pnr-drc: no layout $(PNR_GDS)"; exit 1; }
	@rm -rf $(PNR_DIR)/drc
	@mkdir -p $(PNR_DIR)/drc
	@echo "pnr-drc: log in $(PNR_DIR)/drc/drc.log"
	@start=$$(date +%s); \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) \
	    --mp=$(PNR_DRC_PARTS) --density_thr=1 --run_dir=$(abspath $(PNR_DIR)/drc) \
	    > $(PNR_DIR)/drc/drc.log 2>&1; status=$$?; \
	  echo "drc $$(( $$(date +%s) - start )) s, exit $$status"; \
	  if ! ls $(PNR_DIR)/drc/*.lyrdb > /dev/null 2>&1; then \
	    tail -n 20 $(PNR_DIR)/drc/drc.log; echo "pnr-drc: FAIL (no results)"; exit 1; fi

pnr-lvs:
	@test -f $(PNR_GDS) || { echo "pnr-lvs: no layout $(PNR_GDS)"; exit 1; }
	@test -f $(PNR_CDL) || { echo "pnr-lvs: no netlist $(PNR_CDL)"; exit 1; }
	@rm -rf $(PNR_DIR)/lvs
	@mkdir -p $(PNR_DIR)/lvs
	@echo "pnr-lvs: log in $(PNR_DIR)/lvs/lvs.log"
	@start=$$(date +%s); \
	  python3 $(PDK_KLAYOUT)/lvs/run_lvs.py --layout=$(abspath $(PNR_GDS)) \
	    --netlist=$(abspath $(PNR_CDL)) --topcell=$(SYNTH_TOP) --run_mode=deep \
	    --run_dir=$(abspath $(PNR_DIR)/lvs) > $(PNR_DIR)/lvs/lvs.log 2>&1; status=$$?; \
	  echo "lvs $$(( $$(date +%s) - start )) s, exit $$status"
