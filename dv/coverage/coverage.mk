# Line and branch coverage, included by the top Makefile after its test rules

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions
COV_REPORT := python3 dv/coverage/cov_report.py
VERILATOR_COVERAGE ?= verilator_coverage

# one coverage file per Verilator run of make test
COV_FILES ?= $(foreach unit,$(UNIT_TESTS),$(foreach seed,$(SEEDS),$(BUILD)/vl/$(call field,$(unit),1)/seed$(seed).dat)) \
	$(foreach t,$(TOP_TESTS),$(BUILD)/top-vl/$(call run_name,$(t))/coverage.dat)

.PHONY: coverage coverage-report

# The coverage target takes the test runs themselves, so "make test coverage" runs each of them
# once. coverage-report only merges the files that earlier runs left.
coverage: test-vl test-top-vl
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/summary.txt $(COV_DIR)/missed.txt
	@$(COV_REPORT) --check-only $(COV_FILES) > $(COV_DIR)/kept.txt \
	  || { cat $(COV_DIR)/kept.txt; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/kept.txt) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage merge"; exit 1; }
	@rm -rf $(COV_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; echo "FAIL coverage annotate"; exit 1; }
	@$(COV_REPORT) $(COV_FILES) --merged $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --rtl rtl --covers dv/coverage --min $(COV_MIN) \
	  --summary $(COV_DIR)/summary.txt --missed $(COV_DIR)/missed.txt
