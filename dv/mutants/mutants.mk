MUTANTS ?=
# rows proved equivalent, each with its eqy or sby script in dv/mutants/equiv
MUTANTS_EQUIV := m05 m13 m51
# rows that may survive, each with its reason in the known issues
MUTANTS_WAIVED :=
# Top-level rows that cannot take a run-time selector, each built on its own
# copy. m30, m52 and m53 connect an output port of the parser or a stage to
# the wrong chain slot, which then has two drivers, a construct that Verilator
# builds only with BLKANDNBLK waived. A port connection must be a net, so no
# selector can choose between the two slots.
MUTANTS_ALONE := m30 m52 m53
MUTANTS_ALONE_VFLAGS := -Wno-BLKANDNBLK
# Those copies are built hierarchically and take the stage, parser and
# deparser objects from the compiler cache of the eight-stage build. A file
# named here holds them back until it exists, so that they do not compile those
# blocks beside the eight-stage build.
MUTANTS_ALONE_AFTER ?=
# rows built and run at once, each build with TB_JOBS jobs
MUTANT_JOBS ?= 1
# unit copies are built with coverage like the unit tests of make test, so
# that the compiler cache holds their unchanged objects
MUTANT_UNIT_COVERAGE ?= 1

.PHONY: mutants mutants-equiv mutants-schema

# Every row of the table, or the ids and test names in MUTANTS, against the
# baseline of this tree's own builds. The top-level rows run together on
# build/mutants/schema and the parser rows on build/mutants/schema_prs, each
# behind the run-time selector +kmap_mutant. The other unit rows run on copies
# of their own in build/mutants.
mutants:
	TB_JOBS=$(TB_JOBS) TB_OPT=$(TB_OPT) COVERAGE=$(COVERAGE) UNIT_COVERAGE=$(MUTANT_UNIT_COVERAGE) python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) \
	  --waived "$(MUTANTS_WAIVED)" --equivalent "$(MUTANTS_EQUIV)" --alone "$(MUTANTS_ALONE)" \
	  --alone-vflags="$(MUTANTS_ALONE_VFLAGS)" --alone-after="$(MUTANTS_ALONE_AFTER)" $(MUTANTS)

# the schema copy alone, which make mutants then finds built
mutants-schema:
	TB_JOBS=$(TB_JOBS) TB_OPT=$(TB_OPT) python3 dv/mutants/run.py --schema --alone "$(MUTANTS_ALONE)"

# an sby script is a miter of the unit and its mutated copy, whose tasks must
# all end in a proof, run from the script's folder for its relative file list
mutants-equiv:
	python3 dv/mutants/run.py --apply $(MUTANTS_EQUIV)
	@mkdir -p $(BUILD)/equiv
	@for m in $(MUTANTS_EQUIV); do \
	  if [ -e dv/mutants/equiv/$$m.sby ]; then \
	    log=$(BUILD)/equiv/$$m.sby.log; \
	    (cd dv/mutants/equiv && sby -f --sequential --prefix $(abspath $(BUILD))/equiv/$$m.sby $$m.sby) > $$log 2>&1 && \
	      grep -q "DONE (PASS" $$log && ! grep "DONE (" $$log | grep -qv "DONE (PASS"; \
	  else \
	    log=$(BUILD)/equiv/$$m.eqy.log; \
	    eqy -f -j 1 -d $(BUILD)/equiv/$$m.eqy dv/mutants/equiv/$$m.eqy > $$log 2>&1; \
	  fi || { grep -v "undriven bit" $$log | tail -20; echo "$$m: not proved equivalent"; exit 1; }; \
	  echo "$$m: equivalent"; \
	done
