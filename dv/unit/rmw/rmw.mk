TESTS += rmw_unit

RMW_UNIT_DIR := $(BUILD)/unit/rmw
RMW_UNIT_BIN := $(RMW_UNIT_DIR)/Vtb_rmw
RMW_UNIT_RTL := rtl/lib/kmap_icg.v rtl/lib/kmap_prog_bank.v rtl/lib/kmap_sram_sp.v rtl/lib/kmap_secded_enc.v rtl/lib/kmap_secded_dec.v
RMW_UNIT_RTL_F ?= rtl/stage/rmw.f
RMW_UNIT_SVA := $(wildcard dv/sva/units/kmap_rmw_sva.sv dv/sva/units/kmap_sfu_sva.sv dv/sva/units/kmap_sfu_alu_sva.sv \
	dv/sva/units/kmap_sfu_bind.sv \
	dv/sva/units/kmap_bank_sva.sv dv/sva/units/kmap_units_bind.sv)
RMW_UNIT_SEED ?= 1

# the build runs inside the result rule, so a design that does not compile is a FAIL and make goes on
$(BUILD)/test/rmw_unit.result: dv/unit/rmw/tb_rmw.sv $(RMW_UNIT_SVA) $(RMW_UNIT_RTL) $(wildcard rtl/stage/*.v rtl/stage/*.f rtl/include/*.vh)
	@mkdir -p $(BUILD)/test $(RMW_UNIT_DIR)
	@rm -f $@
	@if [ ! -f $(RMW_UNIT_RTL_F) ]; then \
	  echo "missing $(RMW_UNIT_RTL_F)" > $(BUILD)/test/rmw_unit.log; \
	elif verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -CFLAGS -O1 \
	    --timescale 1ns/1ps -Irtl/include -Mdir $(RMW_UNIT_DIR) --top-module tb_rmw $(RMW_UNIT_RTL) \
	    -f $(RMW_UNIT_RTL_F) $(RMW_UNIT_SVA) dv/unit/rmw/tb_rmw.sv $(COV_UNIT) > $(RMW_UNIT_DIR)/build.log 2>&1; then \
	  $(RMW_UNIT_BIN) +verilator+seed+$(RMW_UNIT_SEED) +verilator+rand+reset+2 $(call cov_run,$(BUILD)/test/rmw_unit) > $(BUILD)/test/rmw_unit.log 2>&1; \
	else \
	  cp $(RMW_UNIT_DIR)/build.log $(BUILD)/test/rmw_unit.log; \
	fi; \
	if grep -q "TEST rmw_unit PASS" $(BUILD)/test/rmw_unit.log && \
	  ! grep -q "%Error" $(BUILD)/test/rmw_unit.log; then echo PASS; else echo FAIL; fi > $@; \
	echo "rmw_unit: $$(cat $@)"
