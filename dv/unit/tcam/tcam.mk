TESTS += tcam_unit

TCAM_UNIT_DIR := $(BUILD)/unit/tcam
TCAM_UNIT_BIN := $(TCAM_UNIT_DIR)/Vtb_tcam
TCAM_UNIT_SRCS := rtl/lib/kmap_icg.v rtl/lib/kmap_prog_bank.v rtl/stage/kmap_tcam.v dv/sva/units/kmap_tcam_sva.sv dv/sva/units/kmap_bank_sva.sv \
	dv/sva/units/kmap_units_bind.sv \
	dv/unit/tcam/tb_tcam.sv

# the build runs inside the result rule, so a design that does not compile is a FAIL and make goes on
$(BUILD)/test/tcam_unit.result: $(TCAM_UNIT_SRCS) $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUILD)/test $(TCAM_UNIT_DIR)
	@rm -f $@
	@if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -CFLAGS -O1 \
	    -Irtl/include -Mdir $(TCAM_UNIT_DIR) --top-module tb_tcam $(TCAM_UNIT_SRCS) $(COV_UNIT) \
	    > $(TCAM_UNIT_DIR)/build.log 2>&1; then \
	  $(TCAM_UNIT_BIN) +verilator+rand+reset+2 $(call cov_run,$(BUILD)/test/tcam_unit) > $(BUILD)/test/tcam_unit.log 2>&1; \
	else \
	  cp $(TCAM_UNIT_DIR)/build.log $(BUILD)/test/tcam_unit.log; \
	fi; \
	if grep -q "TEST tcam_unit PASS" $(BUILD)/test/tcam_unit.log && \
	  ! grep -q "%Error" $(BUILD)/test/tcam_unit.log; then echo PASS; else echo FAIL; fi > $@
