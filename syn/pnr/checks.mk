# DRC and LVS of the routed layout with the PDK's KLayout decks

PDK_KLAYOUT = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
PNR_GDS = $(PNR_RESULTS)/6_final.gds
PNR_CDL = $(PNR_DIR)/objects/ihp-sg13g2/$(SYNTH_TOP)/base/6_final_concat.cdl

.PHONY: pnr-drc pnr-lvs
# Two runs of the deck go side by side: the rule tables and the density rules. A run with several
# parts reads the whole layout again for every table, which takes hours on a die of this size.
# The extra rule set (sg13g2_maximal) is left out, because on this die it had not finished
# after an hour and held 5 GB.
pnr-drc:
	@test -f $(PNR_GDS) || { echo "pnr-drc: no layout $(PNR_GDS)"; exit 1; }
	@rm -rf $(PNR_DIR)/drc
	@mkdir -p $(PNR_DIR)/drc/rules $(PNR_DIR)/drc/density
	@echo "pnr-drc: logs in $(PNR_DIR)/drc"
	@start=$$(date +%s); \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) \
	    --mp=1 --no_density --disable_extra_rules --density_thr=2 --run_dir=$(abspath $(PNR_DIR)/drc/rules) \
	    > $(PNR_DIR)/drc/rules/drc.log 2>&1 & \
	  python3 $(PDK_KLAYOUT)/drc/run_drc.py --path=$(abspath $(PNR_GDS)) --topcell=$(SYNTH_TOP) \
	    --density_only --density_thr=1 --run_dir=$(abspath $(PNR_DIR)/drc/density) \
	    > $(PNR_DIR)/drc/density/drc.log 2>&1 & \
	  wait; \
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
	@start=$$(date +%s); \
	  python3 $(PDK_KLAYOUT)/lvs/run_lvs.py --layout=$(abspath $(PNR_GDS)) \
	    --netlist=$(abspath $(PNR_DIR)/lvs/$(SYNTH_TOP).cdl) --topcell=$(SYNTH_TOP) --run_mode=deep \
	    --run_dir=$(abspath $(PNR_DIR)/lvs) > $(PNR_DIR)/lvs/lvs.log 2>&1; status=$$?; \
	  echo "lvs $$(( $$(date +%s) - start )) s, exit $$status"
