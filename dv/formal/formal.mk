# Formal proofs with SymbiYosys, one verdict line per property

FORMAL_DIR ?= $(BUILD)/formal
FORMAL_LIMIT ?= 600
FORMAL_PARALLEL ?= 4

.PHONY: formal
formal:
	@for tool in python3 yosys sby yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; done
	@python3 dv/formal/run.py --out $(FORMAL_DIR) --limit $(FORMAL_LIMIT) --parallel $(FORMAL_PARALLEL)
