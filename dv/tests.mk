TB_TESTS := smoke regs zonal alu random latency gap reset commit cuckoo errors err_pair throughput throughput_all \
	zonal_load10 zonal_load100 \
	tern_torn tern_modes tern_prio xkey128 sfu_same_cell sfu_neighbour sfu_dbe sfu_starve mtr_wrap mtr_b2b \
	cnt_clear rmw_dbe sidefx_random reset_first rmw_memcmd rmw_rerole sbe_stateful axil_both

# STAGES=2 builds a reduced pipeline into build/tb2 and runs the top-level
# tests alone into build/test2. The unit tests and frames_check (the tshark
# decode of the five-stage zonal program) run in the full build only.
STAGES ?= 8
ifeq ($(STAGES),8)
TESTS += $(TB_TESTS)
TB_BUILD := build/tb
TEST_DIR := $(BUILD)/test
else
TESTS := $(TB_TESTS)
TB_BUILD := build/tb$(STAGES)
TEST_DIR := $(BUILD)/test$(STAGES)
endif

TB_JOBS ?= $(shell nproc)
# optimization of the generated model, the largest share of the build. The
# cold code (construction and the coverage point table, one function of 40,000
# lines) is compiled at -O0: at -O1 that one function took over 40 minutes.
TB_OPT ?= -O1
TB_BIN := $(TB_BUILD)/Vtb_top
TB_RTL_F ?= rtl/kmap.f
TB_SV := dv/tb/kmap_tb.vlt dv/pcap/kmap_pcap_pkg.sv dv/tb/kmap_tb_pkg.sv dv/tb/kmap_axis_if.sv dv/tb/kmap_axil_if.sv \
	dv/tb/kmap_obs_if.sv dv/sva/kmap_top_sva.sv dv/sva/kmap_top_bind.sv $(COV_SV) dv/tb/tb_top.sv
TB_C := $(abspath $(wildcard dv/model/km_*.c) $(wildcard dv/pcap/kp_*.c dv/pcap/kmap_pcap.c))
TB_DEPS := $(TB_SV) $(COV_VLT) dv/tb/kmap_bench.svh dv/tb/kmap_tests.svh dv/tb/kmap_feature_tests.svh \
	dv/tb/kmap_target_tests.svh dv/tb/kmap_rmw_tests.svh \
	$(wildcard dv/model/*.[ch] dv/pcap/*.[ch] rtl/include/*.vh rtl/*/*.v rtl/*/*.f dv/tests/cases/zonal_tables.svh \
	dv/sva/units/*) $(TB_RTL_F)
TB_DEFINES := $(if $(wildcard dv/tests/cases/zonal_tables.svh),+define+KMAP_ZONAL_TABLES)
# The reset is low from time zero. --x-initial-edge gives every flop with an
# asynchronous reset the falling edge it would see at power-up, because a flop
# on a gated clock that never opens would otherwise keep its random start value
# in simulation, which a level-sensitive reset in silicon does not allow.
TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-initial-edge \
	-j $(TB_JOBS) --output-groups 0 \
	--timescale 1ns/1ps --top-module tb_top --Mdir $(TB_BUILD) -o Vtb_top +incdir+rtl/include +incdir+dv/tb +incdir+dv/tests/cases \
	$(TB_DEFINES) +define+KMAP_STAGES=$(STAGES) -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/pcap" \
	-MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2" $(COV_VFLAGS)

TEST_SEED ?= 1
CASES := dv/tests/cases
TEST_ARGS_zonal := +pcap=$(CASES)/zonal_in.pcap +expect=$(CASES)/zonal_expected.txt +out_pcap=$(TEST_DIR)/zonal_out.pcap \
	$(if $(wildcard $(CASES)/zonal_expected.pcap),+expect_pcap=$(CASES)/zonal_expected.pcap) \
	+state=$(CASES)/zonal_state.txt
TEST_ARGS_zonal_load10 := +pcap=$(CASES)/zonal_in.pcap
TEST_ARGS_zonal_load100 := +pcap=$(CASES)/zonal_in.pcap
TEST_ARGS_throughput_all := +max_cycles=600000
TEST_ARGS_random := +verilator+rand+reset+2
TEST_ARGS_reset := +verilator+rand+reset+2
TEST_ARGS_reset_first := +verilator+rand+reset+2
TEST_ARGS_sidefx_random := +verilator+rand+reset+2
TEST_ARGS_throughput := +max_cycles=600000

$(TB_BIN): $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	@start=$$(date +%s); \
	verilator $(TB_VFLAGS) -f $(TB_RTL_F) -f dv/sva/units/units.f $(TB_SV) $(TB_C) > $(TB_BUILD)/build.log 2>&1 || \
	  { tail -40 $(TB_BUILD)/build.log; exit 1; }; \
	echo "testbench build $$(( $$(date +%s) - start )) s" | tee $(TB_BUILD)/build.time

testbench: $(TB_BIN)

# a failing test writes FAIL and leaves make running
$(TEST_DIR)/%.result: $(TB_BIN)
	@mkdir -p $(TEST_DIR) && rm -f $(TEST_DIR)/$*.cov.dat
	@if $(TB_BIN) +test=$* +verilator+seed+$(TEST_SEED) +verilator+error+limit+1000 $(TEST_ARGS_$*) $(call cov_run,$(TEST_DIR)/$*) \
	  > $(TEST_DIR)/$*.log 2>&1 && grep -q "^TEST $* PASS" $(TEST_DIR)/$*.log && \
	  ! grep -q "^\[[0-9]*\] %Error" $(TEST_DIR)/$*.log; then echo PASS > $@; else echo FAIL > $@; fi
	@echo "$*: $$(cat $@)"

.PHONY: testbench
