# DRC and LVS of the routed layout with the PDK's KLayout decks

PDK_KLAYOUT = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
PNR_DRC_RUNNER ?= $(PDK_KLAYOUT)/drc/run_drc.py
PNR_LVS_RUNNER ?= $(PDK_KLAYOUT)/lvs/run_lvs.py
PNR_GDS = $(PNR_RESULTS)/6_final.gds
PNR_CDL = $(PNR_DIR)/objects/ihp-sg13g2/$(SYNTH_TOP)/base/6_final_concat.cdl
PNR_DRC_WAIVERS ?= syn/pnr/drc_waivers.tsv

# The checks share the machine with other jobs, so each process of them is held to
# PNR_CHECK_MEMORY_KB of address space and ends with an error when it runs out.
PNR_CHECK_MEMORY_KB ?= 8000000
PNR_DRC_THREADS ?= 2

.PHONY: pnr-drc pnr-lvs pnr-drc-window
# The whole die holds some 700 million polygons when flattened. Two runs of the deck go one after the other: the rule tables and the density
# rules. A run with several parts reads the whole layout again for every table, which takes
# hours on a die of this size. The extra rule set (sg13g2_maximal) is left out, because on
# this die it had not finished after an hour and held 5 GB.
drc_options_rules = --mp=1 --no_density --disable_extra_rules --density_thr=$(PNR_DRC_THREADS)
drc_options_density = --density_only --density_thr=$(PNR_DRC_THREADS)

# The DRC runner exits 1 whenever it finds a marker, waived ones included, so a run is taken
# as finished on exit 0 with its pass line or exit 1 with its fail line. Any other ending (a
# crash, the memory cap, a table that raised an exception) fails the target, and then no
# result.txt is written. The markers of both runs are then counted against the waivers, and
# one that no waiver names fails the target.
# A worker thread of KLayout that runs out of memory only logs an ERROR line, and the deck
# goes on to the next rule with the markers of that rule lost, so such a line fails the run.
klayout_errors = grep '^ERROR: ' $(1)

pnr-drc:
	@test -f $(PNR_GDS) || { echo "pnr-drc: no layout $(PNR_GDS)"; exit 1; }
	@rm -rf $(PNR_DIR)/drc
	@mkdir -p $(PNR_DIR)/drc/rules $(PNR_DIR)/drc/density
	@echo "pnr-drc: logs in $(PNR_DIR)/drc"
	@ulimit -v $(PNR_CHECK_MEMORY_KB); failed=0; \
	  for part in rules density; do \
	    log=$(PNR_DIR)/drc/$$part/drc.log; \
	    if [ $$part = rules ]; then options="$(drc_options_rules)"; else options="$(drc_options_density)"; fi; \
	    start=$$(date +%s); \
	    python3 $(PNR_DRC_RUNNER) --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) $$options \
	      --run_dir=$(abspath $(PNR_DIR)/drc)/$$part > $$log 2>&1; status=$$?; \
	    echo "drc $$part $$(( $$(date +%s) - start )) s, exit $$status"; \
	    if grep -q 'generated an exception' $$log; then verdict=exception; \
	    elif $(call klayout_errors,$$log) > /dev/null; then verdict=error; \
	    elif [ $$status -eq 0 ] && grep -q 'DRC Check Passed' $$log; then verdict=passed; \
	    elif [ $$status -eq 1 ] && grep -q 'DRC Check Failed' $$log; then verdict=failed; \
	    else verdict=none; fi; \
	    if [ $$verdict = exception ]; then \
	      grep 'generated an exception' $$log; echo "pnr-drc: FAIL (a rule table of the $$part run stopped)"; failed=1; \
	    elif [ $$verdict = error ]; then \
	      $(call klayout_errors,$$log); echo "pnr-drc: FAIL (the $$part run logged an error and may have lost markers)"; failed=1; \
	    elif [ $$verdict = none ]; then \
	      tail -n 20 $$log; echo "pnr-drc: FAIL ($$part run ended with exit $$status and no verdict)"; failed=1; \
	    elif ! ls $(PNR_DIR)/drc/$$part/*.lyrdb > /dev/null 2>&1; then \
	      tail -n 20 $$log; echo "pnr-drc: FAIL (no $$part results)"; failed=1; fi; \
	  done; \
	  test $$failed -eq 0
	@python3 syn/pnr/drc_window.py count --folder $(PNR_DIR)/drc/rules --folder $(PNR_DIR)/drc/density \
	  --waivers $(PNR_DRC_WAIVERS) --output $(PNR_DIR)/drc/result.txt.part
	@mv $(PNR_DIR)/drc/result.txt.part $(PNR_DIR)/drc/result.txt
	@! grep -q '^rule ' $(PNR_DIR)/drc/result.txt \
	  || { echo "pnr-drc: FAIL (markers that no waiver names)"; exit 1; }
	@echo "pnr-drc: PASS"

# The SRAM netlists each define the same shared cells (RSC_IHPSG13_*), and the LVS deck refuses
# a second definition, so only the first one of each name is kept. The copies are identical in
# the PDK's files.
# The runner's exit status and run time go to status.txt beside the log. The target passes
# only on exit 0 with the deck's match line and without its mismatch line.
pnr-lvs:
	@test -f $(PNR_GDS) || { echo "pnr-lvs: no layout $(PNR_GDS)"; exit 1; }
	@test -f $(PNR_CDL) || { echo "pnr-lvs: no netlist $(PNR_CDL)"; exit 1; }
	@rm -rf $(PNR_DIR)/lvs
	@mkdir -p $(PNR_DIR)/lvs
	@awk 'toupper($$1) == ".SUBCKT" { skip = ($$2 in seen); seen[$$2] = 1 } \
	  !skip { print } toupper($$1) == ".ENDS" { skip = 0 }' $(PNR_CDL) > $(PNR_DIR)/lvs/$(SYNTH_TOP).cdl
	@echo "pnr-lvs: log in $(PNR_DIR)/lvs/lvs.log"
	@start=$$(date +%s); ulimit -v $(PNR_CHECK_MEMORY_KB); \
	  python3 $(PNR_LVS_RUNNER) --layout=$(abspath $(PNR_GDS)) \
	    --netlist=$(abspath $(PNR_DIR)/lvs/$(SYNTH_TOP).cdl) --topcell=$(SYNTH_TOP) --run_mode=deep \
	    --run_dir=$(abspath $(PNR_DIR)/lvs) > $(PNR_DIR)/lvs/lvs.log 2>&1; status=$$?; \
	  echo "lvs $$(( $$(date +%s) - start )) s, exit $$status" | tee $(PNR_DIR)/lvs/status.txt; \
	  log=$(PNR_DIR)/lvs/lvs.log; \
	  if grep -q "Netlists don't match" $$log; then \
	    echo "pnr-lvs: FAIL (netlists do not match)"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then tail -n 20 $$log; echo "pnr-lvs: FAIL (exit $$status)"; exit 1; fi; \
	  if $(call klayout_errors,$$log); then echo "pnr-lvs: FAIL (error in the log)"; exit 1; fi; \
	  if ! grep -q 'Netlists match' $$log; then \
	    tail -n 20 $$log; echo "pnr-lvs: FAIL (no verdict in the log)"; exit 1; fi; \
	  echo "pnr-lvs: PASS"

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
	  python3 $(PNR_DRC_RUNNER) --path=$(abspath $(pnr_window)/window.gds) \
	    --topcell=$(SYNTH_TOP)_window --mp=1 --no_density --disable_extra_rules \
	    --density_thr=$(PNR_DRC_THREADS) --run_dir=$(abspath $(pnr_window)) > $(pnr_window)/drc.log 2>&1; status=$$?; \
	  echo "drc window $$(( $$(date +%s) - start )) s, exit $$status"
	@grep -q -E 'DRC Check (Passed|Failed)' $(pnr_window)/drc.log \
	  || { tail -n 20 $(pnr_window)/drc.log; echo "pnr-drc-window: FAIL (no DRC verdict)"; exit 1; }
	@! $(call klayout_errors,$(pnr_window)/drc.log) \
	  || { echo "pnr-drc-window: FAIL (error in the DRC log, markers may be lost)"; exit 1; }
	@python3 syn/pnr/drc_window.py count --window $(PNR_DRC_WINDOW) --border $(PNR_DRC_BORDER) \
	  --folder $(pnr_window) --waivers $(PNR_DRC_WAIVERS) --output $(pnr_window)/result.txt
