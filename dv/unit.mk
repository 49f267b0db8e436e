TESTS += prs_unit frames_check

PRS_UNIT_DIR ?= $(BUILD)/unit/prs
PRS_UNIT_BIN := $(PRS_UNIT_DIR)/Vtb_prs
PRS_UNIT_RTL_F ?= rtl/prs/prs.f
PRS_UNIT_MODEL ?= $(filter-out %/test_model.c,$(wildcard dv/model/*.c))
PRS_UNIT_SRCS := rtl/lib/kmap_slot.v rtl/lib/kmap_icg.v rtl/lib/kmap_prog_bank.v rtl/stage/kmap_pwr.v dv/pcap/kmap_pcap_pkg.sv dv/sva/units/kmap_prs_sva.sv dv/sva/units/kmap_prs_in_sva.sv dv/unit/prs/tb_prs.sv dv/pcap/kmap_pcap.c $(PRS_UNIT_MODEL)
ZONAL_CASES := dv/tests/cases/zonal_in.pcap dv/tests/cases/zonal_in.txt
PRS_UNIT_ARGS = +frames=dv/tests/cases/zonal_in.pcap +sidecar=dv/tests/cases/zonal_in.txt $(TEST_PLUSARGS)
prs_unit_verdict = if grep -q "^TEST prs_unit PASS" $(1) && ! grep -q "%Error" $(1); then echo PASS; else echo FAIL; fi

# the build runs inside the result rule, so a design that does not compile is a FAIL and make goes on
$(BUILD)/test/prs_unit.result: $(PRS_UNIT_SRCS) $(ZONAL_CASES) $(wildcard rtl/prs/*.v rtl/prs/*.f rtl/include/*.vh)
	@mkdir -p $(BUILD)/test $(PRS_UNIT_DIR)
	@rm -f $@
	@if [ ! -f $(PRS_UNIT_RTL_F) ]; then \
	  echo "missing $(PRS_UNIT_RTL_F)" > $(BUILD)/test/prs_unit.log; \
	elif verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -CFLAGS -O1 \
	    -Irtl/include -Mdir $(PRS_UNIT_DIR) --top-module tb_prs -f $(PRS_UNIT_RTL_F) $(PRS_UNIT_SRCS) $(COV_UNIT) \
	    > $(PRS_UNIT_DIR)/build.log 2>&1; then \
	  $(PRS_UNIT_BIN) $(PRS_UNIT_ARGS) $(call cov_run,$(BUILD)/test/prs_unit) > $(BUILD)/test/prs_unit.log 2>&1; \
	else \
	  cp $(PRS_UNIT_DIR)/build.log $(BUILD)/test/prs_unit.log; \
	fi; \
	$(call prs_unit_verdict,$(BUILD)/test/prs_unit.log) > $@

# prs_unit again on the testbench that the rule above built, which every
# parser row of the mutant schema copy runs with its own selector
$(BUILD)/test/prs_unit_rerun.result:
	@mkdir -p $(@D)
	@test -x $(PRS_UNIT_BIN) || { echo "prs_unit_rerun: $(PRS_UNIT_BIN) not built"; exit 1; }
	@$(PRS_UNIT_BIN) $(PRS_UNIT_ARGS) > $(@D)/prs_unit_rerun.log 2>&1; \
	$(call prs_unit_verdict,$(@D)/prs_unit_rerun.log) > $@

# the tshark comparison waits for the zonal test, whose rule comes later in the Makefile
ZONAL_RESULT ?= $(BUILD)/test/zonal.result $(BUILD)/test/zonal_egr.result $(BUILD)/test/zonal_lag.result
.SECONDEXPANSION:
$(BUILD)/test/frames_check.result: dv/pcap/check_frames.py dv/tests/cases/zonal_expected.pcap \
    dv/tests/cases/zonal_egr_expected.pcap dv/tests/cases/zonal_lag_expected.pcap \
    $$(filter $(ZONAL_RESULT),$$(RESULTS)) \
    $$(wildcard $(BUILD)/test/zonal_out.pcap $(BUILD)/test/zonal_egr_out.pcap $(BUILD)/test/zonal_lag_out.pcap)
	@mkdir -p $(BUILD)/test
	@python3 dv/pcap/check_frames.py --got $(BUILD)/test/zonal_out.pcap \
	  --expected dv/tests/cases/zonal_expected.pcap --egress-got $(BUILD)/test/zonal_egr_out.pcap \
	  --egress-expected dv/tests/cases/zonal_egr_expected.pcap --lag-got $(BUILD)/test/zonal_lag_out.pcap \
	  --lag-expected dv/tests/cases/zonal_lag_expected.pcap > $(BUILD)/test/frames_check.log 2>&1; \
	if tail -1 $(BUILD)/test/frames_check.log | grep -qx PASS; then echo PASS; else echo FAIL; fi > $@

.PHONY: frames
frames:
	python3 dv/tests/cases/gen_frames.py
