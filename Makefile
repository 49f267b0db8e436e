SHELL := /bin/bash
export TMPDIR := /tmp

BUILD := build
TOP := kmap_top
RTL_F := rtl/kmap.f
PDK_ROOT ?= /opt/pdk
SRAM_V := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
STDCELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
MACROS := $(SRAM_V)/RM_IHPSG13_1P_512x64_c2_bm_bist.v $(SRAM_V)/RM_IHPSG13_1P_64x64_c2_bm_bist.v

TESTS :=

.PHONY: all lint lint-verilator lint-slang elab test coverage synth power model formal clean

all: lint test elab

# lint: both simulation and synthesis builds
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)

lint-slang:
	slang -q -f $(RTL_F) --top $(TOP)
	slang -q -DSYNTHESIS --ignore-unknown-modules -f $(RTL_F) --top $(TOP)

# elab: yosys reads the synthesis build and checks its structure
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: no latch, loop, undriven or multiply driven net"

synth:
	@mkdir -p $(BUILD)/synth
	yosys -l $(BUILD)/synth/synth.log -c syn/synth.tcl

# power: the stage netlist of make synth with the activity counts of the two
# zonal load tests, which must have run first
POWER_NETLIST ?= build/syn/kmap_stage.v
POWER_LOGS ?= $(TEST_DIR)/zonal_load10.log $(TEST_DIR)/zonal_load100.log
# register toggles per cycle in which the register's clock runs
POWER_DATA_ACTIVITY ?= 0.1
# stages split over POWER_JOBS sta processes, run with make -j
POWER_STAGES ?= 0 1 2 3 4 5 6 7
POWER_JOBS ?= 1
POWER_PARTS := $(addprefix $(BUILD)/power/part,$(addsuffix .log,$(shell seq 0 $$(( $(POWER_JOBS) - 1 )))))

# each sta process holds about 3 GB once the netlist is linked
$(BUILD)/power/part%.log: FORCE
	@mkdir -p $(BUILD)/power
	stages=; n=0; for s in $(POWER_STAGES); do \
	  [ $$(( n % $(POWER_JOBS) )) -eq $* ] && stages="$$stages $$s"; n=$$(( n + 1 )); done; \
	POWER_NETLIST=$(POWER_NETLIST) POWER_LOGS="$(POWER_LOGS)" POWER_DATA_ACTIVITY=$(POWER_DATA_ACTIVITY) \
	  POWER_STAGES="$$stages" sta -no_init -no_splash -exit syn/power.tcl > $@.tmp
	@mv $@.tmp $@

FORCE:

power: $(POWER_PARTS)
	set -o pipefail; POWER_LOGS="$(POWER_LOGS)" POWER_PARTS="$(POWER_PARTS)" \
	  POWER_DATA_ACTIVITY=$(POWER_DATA_ACTIVITY) sta -no_init -no_splash -exit syn/power_sum.tcl | tee $(BUILD)/power/power.log

include dv/coverage/coverage.mk
include dv/unit/secded/secded.mk
include dv/unit/pwr/pwr.mk
include dv/unit/rmw/rmw.mk
include dv/unit/tcam/tcam.mk
include dv/unit/mtr/mtr.mk
include dv/model/model.mk
include dv/unit.mk
include dv/tests.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

RESULTS := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TESTS)))

# every listed known issue may fail without failing the run
test: $(RESULTS)
	@pass=0; fail=0; unexpected=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(TEST_DIR)/$$t.result 2>/dev/null); \
	  if [ "$$r" = PASS ]; then pass=$$((pass+1)); echo "  pass  $$t"; \
	  else fail=$$((fail+1)); \
	    if grep -qx "$$t" dv/known_failures.txt; then echo "  FAIL  $$t (known issue)"; \
	    else unexpected=$$((unexpected+1)); echo "  FAIL  $$t"; fi; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$unexpected -eq 0 ]

# coverage: merges the coverage files of the top-level tests and of the unit
# tests, which it runs with STAGES=2 too, and reports the line and branch points
# of rtl/ per file and the cover points. It fails when a run left no coverage
# file, and on a total of line and branch points below 90% or a missed cover
# point unless that miss (total, or the point's module.name) is listed in
# dv/coverage/known_misses.txt, each of which has its reason in
# doc/known_issues.rst.
COV_UNITS := prs_unit secded pwr_unit rmw_unit tcam_unit mtr_unit
COV_FILES := $(foreach t,$(TB_TESTS),$(TEST_DIR)/$(t).cov.dat) $(foreach t,$(COV_UNITS),$(BUILD)/test/$(t).cov.dat)

coverage: $(RESULTS) $(foreach t,$(COV_UNITS),$(BUILD)/test/$(t).result)
	@test "$(COVERAGE)" = 1 || { echo "coverage: needs COVERAGE=1"; exit 1; }
	@for f in $(COV_FILES); do test -s $$f || { echo "coverage: missing $$f, the run crashed or was built with COVERAGE=0"; exit 1; }; done
	verilator_coverage -write $(TEST_DIR)/coverage.dat $(COV_FILES)
	python3 dv/coverage/report.py --data $(TEST_DIR)/coverage.dat --exclusions dv/coverage/exclusions.txt \
	  --known dv/coverage/known_misses.txt --cover $(COV_SV) -- $(wildcard rtl/*/*.v)

clean:
	rm -rf $(BUILD)
