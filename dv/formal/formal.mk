FORMAL_RUNS :=

include $(wildcard dv/formal/*/*.mk)

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_RUNS))
