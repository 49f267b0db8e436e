TESTS += mtr_unit

MTR_UNIT_DIR := $(BUILD)/unit/mtr
MTR_UNIT_BIN := $(MTR_UNIT_DIR)/Vtb_mtr
MTR_UNIT_RTL_F := rtl/lib/lib.f rtl/stage/rmw.f
MTR_UNIT_SRCS := dv/sva/units/kmap_mtr_sva.sv dv/sva/units/kmap_mtr_bind.sv dv/sva/units/kmap_bank_sva.sv \
	dv/sva/units/kmap_units_bind.sv dv/unit/mtr/tb_mtr.sv
MTR_UNIT_SEED ?= 1

# the build runs inside the result rule, so a design that does not compile is a FAIL and make goes on
$(BUILD)/test/mtr_unit.result: $(MTR_UNIT_SRCS) $(MTR_UNIT_RTL_F) $(wildcard rtl/lib/*.v rtl/stage/kmap_mtr*.v \
    rtl/stage/kmap_rmw.v rtl/include/*.vh)
	@mkdir -p $(BUILD)/test $(MTR_UNIT_DIR)
	@rm -f $@
	@if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME --x-initial unique \
	    -CFLAGS -O1 -Irtl/include -Mdir $(MTR_UNIT_DIR) --top-module tb_mtr $(addprefix -f ,$(MTR_UNIT_RTL_F)) \
	    $(MTR_UNIT_SRCS) $(COV_UNIT) > $(MTR_UNIT_DIR)/build.log 2>&1; then \
	  $(MTR_UNIT_BIN) +seed=$(MTR_UNIT_SEED) +verilator+seed+$(MTR_UNIT_SEED) +verilator+rand+reset+2 \
	    +verilator+error+limit+1000 $(call cov_run,$(BUILD)/test/mtr_unit) > $(BUILD)/test/mtr_unit.log 2>&1; \
	else \
	  cp $(MTR_UNIT_DIR)/build.log $(BUILD)/test/mtr_unit.log; \
	fi; \
	if grep -q "^TEST mtr_unit PASS" $(BUILD)/test/mtr_unit.log && \
	  ! grep -q "%Error" $(BUILD)/test/mtr_unit.log; then echo PASS; else echo FAIL; fi > $@
	@echo "mtr_unit: $$(cat $@)"
