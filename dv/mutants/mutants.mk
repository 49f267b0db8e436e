MUTANTS ?=

.PHONY: mutants

# every row of the table, or the ids and test names in MUTANTS
mutants:
	python3 dv/mutants/run.py $(MUTANTS)
