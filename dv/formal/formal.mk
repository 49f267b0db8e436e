# one fragment per proof, each adds its result file to FORMAL
FORMAL :=

include $(wildcard dv/formal/*/*.mk)

.PHONY: formal
formal: $(FORMAL)
	@for f in $(FORMAL); do echo "  $$(cat $$f)  $$(basename $$f .status)"; done
	@! grep -qv PASS $(FORMAL)
