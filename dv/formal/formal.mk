# one fragment per proof, each adds its result file to FORMAL
FORMAL :=

include dv/formal/tcam/tcam.mk

.PHONY: formal
formal: $(FORMAL)
	@for f in $(FORMAL); do echo "  $$(cat $$f)  $$(basename $$f .status)"; done
	@! grep -qv PASS $(FORMAL)
