FORMAL += $(BUILD)/formal/rmw.status

# unbounded proof that the forwarding loop equals sequential update, run from
# the folder of the .sby file because its file list is relative to it
$(BUILD)/formal/rmw.status: dv/formal/rmw/rmw.sby $(wildcard dv/formal/rmw/*.sv) rtl/stage/kmap_rmw.v \
    rtl/lib/kmap_secded_enc.v rtl/lib/kmap_secded_dec.v $(wildcard rtl/include/*.vh)
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/rmw $@
	@cd dv/formal/rmw && sby -f -d $(abspath $(BUILD))/formal/rmw rmw.sby > $(abspath $(BUILD))/formal/rmw.log 2>&1; \
	if grep -q "DONE (PASS" $(abspath $(BUILD))/formal/rmw.log; then echo PASS; else echo FAIL; fi > $(abspath $@)
