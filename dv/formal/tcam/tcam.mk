FORMAL += $(BUILD)/formal/tcam.status

# unbounded proof (abc pdr) of entry write atomicity on two entries per block and 4-bit keys
$(BUILD)/formal/tcam.status: dv/formal/tcam/tcam.sby dv/formal/tcam/kmap_tcam_formal.sv rtl/stage/kmap_tcam.v rtl/lib/kmap_icg.v rtl/lib/kmap_prog_bank.v \
    $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUILD)/formal
	@rm -f $@
	@sby -f -d $(BUILD)/formal/tcam dv/formal/tcam/tcam.sby > $(BUILD)/formal/tcam.log 2>&1; \
	if grep -q "DONE (PASS" $(BUILD)/formal/tcam.log; then echo PASS; else echo FAIL; fi > $@
