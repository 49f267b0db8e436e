MUTANTS ?=
# rows proved equivalent, each with its eqy script in dv/mutants/equiv
MUTANTS_EQUIV := m13

.PHONY: mutants mutants-equiv

# every row of the table, or the ids and test names in MUTANTS; each row
# builds its own testbench with TB_JOBS jobs at TB_OPT
mutants:
	TB_JOBS=$(TB_JOBS) TB_OPT=$(TB_OPT) python3 dv/mutants/run.py $(MUTANTS)

mutants-equiv:
	python3 dv/mutants/run.py --apply $(MUTANTS_EQUIV)
	@for m in $(MUTANTS_EQUIV); do \
	  eqy -f -j 1 -d $(BUILD)/mutants/$$m.eqy dv/mutants/equiv/$$m.eqy > $(BUILD)/mutants/$$m.eqy.log 2>&1 || \
	    { tail -20 $(BUILD)/mutants/$$m.eqy.log; echo "$$m: not proved equivalent"; exit 1; }; \
	  echo "$$m: equivalent"; \
	done
