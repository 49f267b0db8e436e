# one fragment per proof, each adds its result file to FORMAL
FORMAL :=

include $(wildcard dv/formal/*/*.mk)

.PHONY: formal
formal: $(FORMAL)
	@test -n "$(FORMAL)" || { echo "formal: no proof found in dv/formal"; exit 1; }
	@for f in $(FORMAL); do echo "  $$(cat $$f)  $$(basename $$f .status)"; done
	@! grep -qv PASS $(FORMAL)
