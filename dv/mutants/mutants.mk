MUTANTS ?=
# rows proved equivalent, each with its eqy script in dv/mutants/equiv
MUTANTS_EQUIV := m13
# rows that may survive, each with its reason in the known issues
MUTANTS_WAIVED := m05
# rows built and run at once, each build with TB_JOBS jobs
MUTANT_JOBS ?= 1
# unit copies are built with coverage like the unit tests of make test, so
# that the compiler cache holds their unchanged objects
MUTANT_UNIT_COVERAGE ?= 1

.PHONY: mutants mutants-equiv

# every row of the table, or the ids and test names in MUTANTS, each on its
# own copy in build/mutants, against the baseline of this tree's own builds
mutants:
	TB_JOBS=$(TB_JOBS) TB_OPT=$(TB_OPT) COVERAGE=$(COVERAGE) UNIT_COVERAGE=$(MUTANT_UNIT_COVERAGE) python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) \
	  --waived "$(MUTANTS_WAIVED)" --equivalent "$(MUTANTS_EQUIV)" $(MUTANTS)

mutants-equiv:
	python3 dv/mutants/run.py --apply $(MUTANTS_EQUIV)
	@mkdir -p $(BUILD)/equiv
	@for m in $(MUTANTS_EQUIV); do \
	  eqy -f -j 1 -d $(BUILD)/equiv/$$m.eqy dv/mutants/equiv/$$m.eqy > $(BUILD)/equiv/$$m.eqy.log 2>&1 || \
	    { tail -20 $(BUILD)/equiv/$$m.eqy.log; echo "$$m: not proved equivalent"; exit 1; }; \
	  echo "$$m: equivalent"; \
	done
