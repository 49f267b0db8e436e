TESTS += secded

$(BUILD)/unit/secded/Vtb_secded: dv/unit/secded/tb_secded.sv rtl/lib/kmap_secded_enc.v rtl/lib/kmap_secded_dec.v
	@mkdir -p $(BUILD)/unit/secded
	verilator --binary --timing -Wno-fatal -Wno-WIDTH -j 2 -CFLAGS -O1 -Mdir $(BUILD)/unit/secded \
	  --top-module tb_secded $^ $(COV_VFLAGS) > $(BUILD)/unit/secded/build.log 2>&1 || (tail -20 $(BUILD)/unit/secded/build.log; false)

$(BUILD)/test/secded.result: $(BUILD)/unit/secded/Vtb_secded
	@mkdir -p $(BUILD)/test
	@$< $(call cov_run,$(BUILD)/test/secded) > $(BUILD)/test/secded.log 2>&1; \
	if grep -q "^TEST secded PASS" $(BUILD)/test/secded.log && \
	  ! grep -q "%Error" $(BUILD)/test/secded.log; then echo PASS; else echo FAIL; fi > $@; echo "secded: $$(cat $@)"
