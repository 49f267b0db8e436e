TB_TESTS := smoke regs reg_fields zonal alu random latency gap reset commit cuckoo errors err_pair throughput throughput_all \
	zonal_load10 zonal_load100 \
	tern_torn tern_modes tern_prio xkey128 sfu_same_cell sfu_neighbour sfu_dbe sfu_starve mtr_wrap mtr_b2b \
	cnt_clear rmw_dbe sidefx_random reset_first rmw_memcmd rmw_rerole sbe_stateful axil_both \
	axil_owed rmw_raw_near sfu_default_ad rmw_cmd_rerole pwr_idle seq_jump \
	egr_regs egr_throughput egr_saturate egr_arb_write egr_gap egr_reset egr_hold sparse egr_mixed egr_shared egr_commit zonal_egr \
	sel_regs alu_hashop sel_basic sel_member sel_resize sel_throughput zonal_lag

# Tests that need all eight stages run on the full build (build/tb, results in
# build/test), the others on the two-stage build (build/tb2, results in
# build/test2), which is also the baseline of the top-level mutant rows.
# STAGES=N builds build/tbN and runs every top-level test there alone. The
# unit tests and frames_check (the tshark decode of the five-stage zonal
# program) run with STAGES=8 only.
TB_FULL_TESTS := zonal latency throughput throughput_all zonal_load10 zonal_load100 zonal_egr sel_throughput zonal_lag

STAGES ?= 8
ifeq ($(STAGES),8)
TB_BUILD := build/tb
TEST_DIR := $(BUILD)/test
TB_RESULTS := $(foreach t,$(TB_TESTS),$(if $(filter $(t),$(TB_FULL_TESTS)),$(TEST_DIR),$(BUILD)/test2)/$(t).result)
RESULTS := $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TESTS))) $(TB_RESULTS)
TESTS += $(TB_TESTS)
else
TB_BUILD := build/tb$(STAGES)
TEST_DIR := $(BUILD)/test$(STAGES)
TB_RESULTS := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TB_TESTS)))
RESULTS := $(TB_RESULTS)
TESTS := $(TB_TESTS)
endif

# the C++ of every build goes through ccache when it is installed, with paths
# relative to the tree, so that the unit mutant copies in build/mutants hit too
export OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
# Python sets LC_CTYPE when it starts without a locale, as in CI, and ccache
# hashes the locale, so the builds that dv/mutants/run.py starts would never
# hit the objects of this tree's own builds. The locale only changes the
# language of compiler messages.
export CCACHE_SLOPPINESS ?= locale
# The build goes without a precompiled header: ccache hashes it into every
# object, and it was compiled at OPT_FAST, so the files that tb_opt.mk takes to
# -O0 would refuse it.
TB_NO_PCH := VK_PCH_I_FAST= VK_PCH_I_SLOW=

TB_JOBS ?= $(shell nproc)
# optimization of the generated model, the largest share of the build. The
# cold code (construction and the coverage point table, one function of 40,000
# lines) is compiled at -O0: at -O1 that one function took over 40 minutes.
TB_OPT ?= -O1
TB_BIN := $(TB_BUILD)/Vtb_top
TB_RTL_F ?= rtl/kmap.f
# A hierarchical build verilates and compiles the stage, parser and deparser
# once each, as blocks of their own, however many instances there are, and
# the testbench observes the stage through probes inside it. The eight-stage
# build is hierarchical (TB8_HIER), which halves its C++, and the other builds
# are flat (TB_HIER). Verilator's coverage write crashes in a hierarchical
# model, so a hierarchical build is made without coverage.
TB_HIER ?= 0
TB8_HIER ?= 1
tb_hier = $(if $(filter build/tb,$(1)),$(TB8_HIER),$(TB_HIER))
tb_cov = $(if $(filter 1,$(call tb_hier,$(1))),0,$(COVERAGE))
TB_PROBES := dv/tb/kmap_stage_probe.sv dv/tb/kmap_slot_probe.sv
tb_sv = $(if $(filter 1,$(call tb_hier,$(1))),dv/tb/kmap_tb_hier.vlt,dv/tb/kmap_tb.vlt) $(TB_SV) \
	$(if $(filter 1,$(call tb_hier,$(1))),$(TB_PROBES)) dv/tb/tb_top.sv
# unit port recorders, idle unless +record names a folder
RECORD_SV := $(addprefix dv/gl/replay/,kmap_csr_record.sv kmap_prs_record.sv kmap_dep_record.sv \
	kmap_stage_record.sv kmap_record_bind.sv)
TB_SV := dv/pcap/kmap_pcap_pkg.sv dv/tb/kmap_tb_pkg.sv dv/tb/kmap_axis_if.sv dv/tb/kmap_axil_if.sv \
	dv/tb/kmap_obs_if.sv dv/sva/kmap_top_sva.sv dv/sva/kmap_top_bind.sv $(RECORD_SV) $(COV_SV)
TB_C := $(abspath $(wildcard dv/model/km_*.c) $(wildcard dv/pcap/kp_*.c dv/pcap/kmap_pcap.c))
tb_c = $(TB_C) $(if $(filter 1,$(call tb_hier,$(1))),$(abspath dv/tb/kmap_obs.c))
TB_DEPS := $(TB_SV) dv/tb/kmap_tb.vlt dv/tb/kmap_tb_hier.vlt $(TB_PROBES) dv/tb/kmap_obs.c dv/tb/tb_top.sv $(COV_VLT) dv/tb/kmap_bench.svh dv/tb/kmap_tests.svh dv/tb/kmap_feature_tests.svh \
	dv/tb/kmap_target_tests.svh dv/tb/kmap_rmw_tests.svh dv/tb/kmap_egress_tests.svh dv/tb/kmap_egress_flow_tests.svh dv/tb/kmap_sel_tests.svh dv/tb/kmap_sel_traffic_tests.svh \
	dv/tb/kmap_lag_tests.svh \
	$(wildcard dv/model/*.[ch] dv/pcap/*.[ch] rtl/include/*.vh rtl/*/*.v rtl/*/*.f dv/tests/cases/zonal_tables.svh \
	dv/tests/cases/zonal_lag_tables.svh \
	dv/sva/units/* dv/gl/replay/*.vh dv/gl/replay/*.svh) $(TB_RTL_F)
TB_DEFINES := $(if $(wildcard dv/tests/cases/zonal_tables.svh),+define+KMAP_ZONAL_TABLES)
# The reset falls after the first time step, but the synchronized reset of the
# top can start low. --x-initial-edge gives every flop with an asynchronous
# reset the falling edge it would see at power-up, because a flop on a gated
# clock that never opens would otherwise keep its random start value in
# simulation, which a level-sensitive reset in silicon does not allow.
# TB_EXTRA_VFLAGS is for the build of a mutant row that Verilator would refuse
TB_EXTRA_VFLAGS ?=
tb_vflags = $(TB_VFLAGS) $(TB_EXTRA_VFLAGS) $(if $(filter 1,$(call tb_hier,$(1))),+define+KMAP_HIER --hierarchical) \
	$(if $(filter 1,$(call tb_cov,$(1))),--coverage-line --coverage-user $(COV_VLT))
TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-initial-edge \
	-j $(TB_JOBS) --output-groups 0 \
	--timescale 1ns/1ps --top-module tb_top -o Vtb_top +incdir+rtl/include +incdir+dv/tb +incdir+dv/tests/cases \
	+incdir+dv/gl/replay \
	$(TB_DEFINES) -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/pcap" \
	-MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 $(TB_NO_PCH) -f tb_opt.mk"

TEST_SEED ?= 1
# TEST_STOP=1 ends a run at its first error, as the mutant rows do
TEST_STOP ?= 0
TEST_ERROR_ARGS := $(if $(filter 1,$(TEST_STOP)),+stop_first_error +verilator+error+limit+1,+verilator+error+limit+1000)
# TEST_MAX_CYCLES sets the cycle watchdog ahead of the test's own setting
TEST_MAX_CYCLES ?=
TEST_ERROR_ARGS += $(if $(TEST_MAX_CYCLES),+max_cycles=$(TEST_MAX_CYCLES))
# TEST_PLUSARGS go to every run, as the selector of a mutant row
TEST_PLUSARGS ?=
TEST_ERROR_ARGS += $(TEST_PLUSARGS)
# every RTL top-level run starts from the random flop and memory contents of its seed
TEST_INIT_ARGS := +verilator+rand+reset+2
CASES := dv/tests/cases
TEST_ARGS_zonal = +pcap=$(CASES)/zonal_in.pcap +expect=$(CASES)/zonal_expected.txt +out_pcap=$(@D)/zonal_out.pcap \
	+expect_pcap=$(CASES)/zonal_expected.pcap +state=$(CASES)/zonal_state.txt
TEST_ARGS_zonal_load10 := +pcap=$(CASES)/zonal_in.pcap
TEST_ARGS_zonal_load100 := +pcap=$(CASES)/zonal_in.pcap
TEST_ARGS_throughput_all := +max_cycles=600000
TEST_ARGS_throughput := +max_cycles=600000
TEST_ARGS_sel_throughput := +max_cycles=600000
TEST_ARGS_zonal_egr = +out_dir=$(@D)
TEST_ARGS_zonal_lag = +out_dir=$(@D)
TEST_ARGS_sel_basic := +max_cycles=1500000

tb_stages = $(if $(filter build/tb,$(1)),8,$(patsubst build/tb%,%,$(1)))
TB_BINS := $(sort build/tb/Vtb_top build/tb2/Vtb_top $(TB_BIN))

# The clone function of the program class is some 13,000 lines, which take
# minutes to compile at -O1 and seconds at -O0, so that file is built at -O0.
# MAKEFILES hands the rule to the model's own make below the hierarchical one,
# and there a second rule marks the top model's own verilation.
# Verilator's hierarchical makefile makes a block's wrapper and its makefile
# two targets of one rule, so make -j verilated every block twice at once, and
# the block's library could be archived from a class list that the other run
# was rewriting. The rules below, which the -f of -MAKEFLAGS reads after
# that makefile, take the makefile from the wrapper's one verilation.
# The top's own verilation builds and links the model in a make of its
# own, which would archive the block libraries a second time while the
# hierarchical make is still archiving them, so the top waits for them.
$(TB_BINS): %/Vtb_top: $(TB_DEPS)
	@mkdir -p $*
	@echo '%kmap_prog__Vclpkg__0.o: override OPT_FAST := -O0' > $*/tb_opt.mk
	@echo 'hier_launch_verilator: VM_HIER_VERILATOR += $$(if $$(findstring Vtb_top__hier,$$(VM_HIER_LAUNCH_VERILATOR_ARGSFILE)),+define+KMAP_HIER_TOP)' \
	  >> $*/tb_opt.mk
	@for block in kmap_stage kmap_prs kmap_dep; do \
	  printf 'V%s/V%s.mk: V%s/%s.sv\n\t@true\n' $$block $$block $$block $$block >> $*/tb_opt.mk; \
	done
	@if [ $(call tb_hier,$*) = 1 ]; then \
	  echo 'Vtb_top.mk: Vkmap_prs/libkmap_prs.a Vkmap_stage/libkmap_stage.a Vkmap_dep/libkmap_dep.a' >> $*/tb_opt.mk; \
	fi
	@start=$$(date +%s); \
	MAKEFILES=$(CURDIR)/$*/tb_opt.mk verilator $(call tb_vflags,$*) --Mdir $* +define+KMAP_STAGES=$(call tb_stages,$*) -f $(TB_RTL_F) -f dv/sva/units/units.f \
	  $(call tb_sv,$*) $(call tb_c,$*) > $*/build.log 2>&1 || { tail -40 $*/build.log; exit 1; }; \
	echo "testbench build $$(( $$(date +%s) - start )) s" | tee $*/build.time

testbench: $(TB_BIN)

# a failing test writes FAIL and leaves make running; $(1) is the build
define tb_run
@mkdir -p $(@D) && rm -f $(@D)/$*.cov.dat
@start=$$(date +%s); \
if $(1)/Vtb_top +test=$* +verilator+seed+$(TEST_SEED) $(TEST_INIT_ARGS) $(TEST_ERROR_ARGS) $(TEST_ARGS_$*) \
  $(if $(filter 1,$(call tb_cov,$(1))),+verilator+coverage+file+$(@D)/$*.cov.dat) \
  > $(@D)/$*.log 2>&1 && grep -q "^TEST $* PASS" $(@D)/$*.log && \
  ! grep -q "^\[[0-9]*\] %Error" $(@D)/$*.log; then echo PASS > $@; else echo FAIL > $@; fi; \
echo "$$(( $$(date +%s) - start ))" > $(@D)/$*.time
@echo "$*: $$(cat $@) ($$(cat $(@D)/$*.time) s, $(1))"
endef

$(BUILD)/test/%.result: build/tb/Vtb_top
	$(call tb_run,build/tb)

$(BUILD)/test2/%.result: build/tb2/Vtb_top
	$(call tb_run,build/tb2)

ifeq ($(filter 2 8,$(STAGES)),)
$(TEST_DIR)/%.result: $(TB_BIN)
	$(call tb_run,$(TB_BUILD))
endif

# the results of make test that need no eight-stage build, which .ci/run
# takes first so that the mutant rows find their baseline
TEST_SHORT := $(filter-out $(BUILD)/test/frames_check.result $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TB_FULL_TESTS))),$(RESULTS))

test-short: $(TEST_SHORT)

.PHONY: testbench test-short
