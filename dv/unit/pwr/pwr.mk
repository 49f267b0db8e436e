TESTS += pwr_unit

PWR_UNIT_DIR := $(BUILD)/unit/pwr
PWR_UNIT_BIN := $(PWR_UNIT_DIR)/Vtb_pwr
PWR_UNIT_RTL := rtl/lib/kmap_icg.v rtl/stage/kmap_pwr.v
PWR_UNIT_SRCS := dv/sva/units/kmap_pwr_sva.sv dv/sva/units/kmap_pwr_bind.sv dv/unit/pwr/tb_pwr.sv

# the build runs inside the result rule, so a design that does not compile is a FAIL and make goes on
$(BUILD)/test/pwr_unit.result: $(PWR_UNIT_SRCS) $(PWR_UNIT_RTL) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUILD)/test $(PWR_UNIT_DIR)
	@rm -f $@
	@if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -CFLAGS -O1 \
	    -Irtl/include -Mdir $(PWR_UNIT_DIR) --top-module tb_pwr $(PWR_UNIT_RTL) $(PWR_UNIT_SRCS) $(COV_UNIT) \
	    > $(PWR_UNIT_DIR)/build.log 2>&1; then \
	  $(PWR_UNIT_BIN) $(call cov_run,$(BUILD)/test/pwr_unit) > $(BUILD)/test/pwr_unit.log 2>&1; \
	else \
	  cp $(PWR_UNIT_DIR)/build.log $(BUILD)/test/pwr_unit.log; \
	fi; \
	if grep -q "^TEST pwr_unit PASS" $(BUILD)/test/pwr_unit.log && \
	  ! grep -q "%Error" $(BUILD)/test/pwr_unit.log; then echo PASS; else echo FAIL; fi > $@
