# Equivalence proofs of the mutant rows whose test column reads miter:MODULE:NSYM
MITER_ROWS := $(shell awk -F'\t' '$$8 ~ /^miter:/ {print $$1}' dv/mutants/mutants.tsv)

.PHONY: mutant-proofs

mutant-proofs: venv
	@[ -n "$(MITER_ROWS)" ] || { echo "mutant-proofs: no miter rows"; exit 1; }
	@failed=0; for row in $(MITER_ROWS); do \
	  $(PY) dv/mutants/miter.py $$row || failed=$$((failed + 1)); \
	done; \
	echo "mutant-proofs: $$failed of $(words $(MITER_ROWS)) not proved"; \
	[ $$failed -eq 0 ]
