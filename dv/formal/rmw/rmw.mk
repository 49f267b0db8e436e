FORMAL_RUNS += rmw

# unbounded proof that the forwarding loop equals sequential update, run from
# the folder of the .sby file because its file list is relative to it
.PHONY: formal-rmw
formal-rmw:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/rmw
	@cd dv/formal/rmw && sby -f -d $(abspath $(BUILD))/formal/rmw rmw.sby > $(abspath $(BUILD))/formal/rmw.log 2>&1; \
	if grep -q "DONE (PASS" $(abspath $(BUILD))/formal/rmw.log; then echo "formal rmw: PASS"; \
	else tail -20 $(abspath $(BUILD))/formal/rmw.log; echo "formal rmw: FAIL"; false; fi
