# DRC and LVS of the routed layout with the PDK's KLayout decks

PDK_KLAYOUT = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
PNR_GDS = $(PNR_RESULTS)/6_final.gds
PNR_CDL = $(PNR_DIR)/objects/ihp-sg13g2/$(SYNTH_TOP)/base/6_final_concat.cdl

# The checks share the machine with other jobs, so each process of them is held to
# PNR_CHECK_MEMORY_KB of address space and ends with an error when it runs out.
PNR_CHECK_MEMORY_KB ?= 8000000
PNR_DRC_THREADS ?= 2

.PHONY: pnr-drc pnr-lvs pnr-drc-window
# The whole die holds some 700 million polygons when flattened. Two runs of the deck go one after the other: the rule tables and the density
# rules. A run with several parts reads the whole layout again for every table, which takes
# hours on a die of this size. The extra rule set (sg13g2_maximal) is left out, because on
# this die it had not finished after an hour and held 5 GB.
pnr-drc:
	@test -f $(PNR_GDS) || { echo "pnr-drc: no layout $(PNR_GDS)"; exit 1; }
	@rm -rf $(PNR_DIR)/drc
	@mkdir -p $(PNR_DIR)/drc/rules $(PNR_DIR)/drc/density
	@echo "pnr-drc: logs in $(PNR_DIR)/drc"
	@start=$$(date +%s); ulimit -v $(PNR_CHECK_MEMORY_KB); \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) \
	    --mp=1 --no_density --disable_extra_rules --density_thr=$(PNR_DRC_THREADS) \
	    --run_dir=$(abspath $(PNR_DIR)/drc/rules) > $(PNR_DIR)/drc/rules/drc.log 2>&1; \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) \
	    --density_only --density_thr=$(PNR_DRC_THREADS) --run_dir=$(abspath $(PNR_DIR)/drc/density) \
	    > $(PNR_DIR)/drc/density/drc.log 2>&1; \
	  echo "drc $$(( $$(date +%s) - start )) s"; \
	  for part in rules density; do \
	    if ! ls $(PNR_DIR)/drc/$$part/*.lyrdb > /dev/null 2>&1; then \
	      tail -n 20 $(PNR_DIR)/drc/$$part/drc.log; echo "pnr-drc: FAIL (no $$part results)"; exit 1; fi; \
	  done

# The SRAM netlists each define the same shared cells (RSC_IHPSG13_*), and the LVS deck refuses
# a second definition, so only the first one of each name is kept. The copies are identical in
# the PDK's files.
pnr-lvs:
	@test -f $(PNR_GDS) || { echo "pnr-lvs: no layout $(PNR_GDS)"; exit 1; }
	@test -f $(PNR_CDL) || { echo "pnr-lvs: no netlist $(PNR_CDL)"; exit 1; }
	@rm -rf $(PNR_DIR)/lvs
	@mkdir -p $(PNR_DIR)/lvs
	@awk 'toupper($$1) == ".SUBCKT" { skip = ($$2 in seen); seen[$$2] = 1 } \
	  !skip { print } toupper($$1) == ".ENDS" { skip = 0 }' $(PNR_CDL) > $(PNR_DIR)/lvs/$(SYNTH_TOP).cdl
	@echo "pnr-lvs: log in $(PNR_DIR)/lvs/lvs.log"
	@start=$$(date +%s); ulimit -v $(PNR_CHECK_MEMORY_KB); \
	  python3 $(PDK_KLAYOUT)/lvs/run_lvs.py --layout=$(abspath $(PNR_GDS)) \
	    --netlist=$(abspath $(PNR_DIR)/lvs/$(SYNTH_TOP).cdl) --topcell=$(SYNTH_TOP) --run_mode=deep \
	    --run_dir=$(abspath $(PNR_DIR)/lvs) > $(PNR_DIR)/lvs/lvs.log 2>&1; status=$$?; \
	  echo "lvs $$(( $$(date +%s) - start )) s, exit $$status"

# DRC of one window of the die
# The whole die does not finish here (see pnr-drc), so make pnr checks a window of standard
# cells, routing, fill and the pin edges of two database macros with the rule tables. The
# layout is clipped PNR_DRC_BORDER um beyond the window on every side, and only markers that
# lie wholly inside the window are counted, because shapes cut by the clip break rules at its
# edge. Density rules need the whole die and are not run here. Markers of a rule inside a PDK cell
# listed in drc_waivers.tsv are counted apart, with the reason given there.
PNR_DRC_WINDOW ?= 1100,650,1700,1250
PNR_DRC_BORDER ?= 30
pnr_window = $(PNR_DIR)/drc_window

pnr-drc-window:
	@test -f $(PNR_GDS) || { echo "pnr-drc-window: no layout $(PNR_GDS)"; exit 1; }
	@rm -rf $(pnr_window)
	@mkdir -p $(pnr_window)
	@echo "pnr-drc-window: $(PNR_DRC_WINDOW) um, log in $(pnr_window)"
	@python3 syn/pnr/drc_window.py clip --window $(PNR_DRC_WINDOW) --border $(PNR_DRC_BORDER) \
	  --gds $(PNR_GDS) --top $(SYNTH_TOP) --output $(pnr_window)/window.gds
	@start=$$(date +%s); ulimit -v $(PNR_CHECK_MEMORY_KB); \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(pnr_window)/window.gds) \
	    --topcell=$(SYNTH_TOP)_window --mp=1 --no_density --disable_extra_rules \
	    --density_thr=$(PNR_DRC_THREADS) --run_dir=$(abspath $(pnr_window)) > $(pnr_window)/drc.log 2>&1; status=$$?; \
	  echo "drc window $$(( $$(date +%s) - start )) s, exit $$status"
	@grep -q -E 'DRC Check (Passed|Failed)' $(pnr_window)/drc.log \
	  || { tail -n 20 $(pnr_window)/drc.log; echo "pnr-drc-window: FAIL (no DRC verdict)"; exit 1; }
	@python3 syn/pnr/drc_window.py count --window $(PNR_DRC_WINDOW) --border $(PNR_DRC_BORDER) \
	  --folder $(pnr_window) --waivers syn/pnr/drc_waivers.tsv --output $(pnr_window)/result.txt
