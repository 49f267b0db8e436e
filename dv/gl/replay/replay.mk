# record: zonal_load10 and zonal_load100 on the eight-stage RTL build, shortened
# to GL_HEADERS headers, with the ports of every unit instance written per
# cycle from the first clock edge to the end of the run (+record), and the
# counted window in window.txt
RECORD_DIR := $(BUILD)/record/$(GL_HEADERS)
REPLAY_DIR := $(BUILD)/replay/$(GL_HEADERS)
REPLAY_UNITS := kmap_csr kmap_prs kmap_dep kmap_stage
REPLAY_INSTANCES := kmap_csr kmap_prs kmap_dep $(addprefix kmap_stage,0 1 2 3 4 5 6 7)
replay_unit = $(if $(filter kmap_stage%,$(1)),kmap_stage,$(1))
replay_netlist = $(call syn_dir,$(1))/$(1).v

$(RECORD_DIR)/%.result: build/tb/Vtb_top
	@rm -rf $(@D)/$* && mkdir -p $(@D)/$*
	@start=$$(date +%s); \
	if build/tb/Vtb_top +test=$* +verilator+seed+$(TEST_SEED) $(TEST_INIT_ARGS) $(TEST_ERROR_ARGS) \
	  $(TEST_ARGS_$*) +zonal_headers=$(GL_HEADERS) +record=$(@D)/$* > $(@D)/$*.log 2>&1 && \
	  grep -q "^TEST $* PASS" $(@D)/$*.log && ! grep -q "^\[[0-9]*\] %Error" $(@D)/$*.log && \
	  test -s $(@D)/$*/window.txt; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(( $$(date +%s) - start ))" > $(@D)/$*.time
	@echo "$*: $$(cat $@) ($$(cat $(@D)/$*.time) s, $(GL_HEADERS) headers, recorded)"

record: $(addprefix $(RECORD_DIR)/,$(addsuffix .result,$(GL_TESTS)))

# One Icarus build per unit netlist of make synth with the PDK's cell and
# memory models, shared by every instance and run of that unit. An output
# listed in <unit>_held.vh is a header register without reset, compared from
# the first header that reaches it.
replay_held = $(if $(wildcard dv/gl/replay/$(1)_held.vh),'-DREPLAY_HELD="$(1)_held.vh"')

$(BUILD)/replay/%/replay.vvp: dv/gl/replay/kmap_replay_tb.v dv/gl/replay/%_ports.vh $$(wildcard dv/gl/replay/$$*_held.vh)
	@test -s $(call replay_netlist,$*) || { echo "replay: no $(call replay_netlist,$*), run make synth"; exit 1; }
	@mkdir -p $(@D)
	/usr/bin/time -v -o $(@D)/compile.time iverilog -g2005 -gno-specify -o $@.tmp -s kmap_replay_tb \
	  -Idv/gl/replay -DREPLAY_UNIT=$* '-DREPLAY_PORTS="$*_ports.vh"' $(call replay_held,$*) -DFUNCTIONAL \
	  dv/gl/replay/kmap_replay_tb.v $(call replay_netlist,$*) $(GL_MODELS) 2> $(@D)/compile.log || \
	  { grep -v "sorry: ifnone with an edge-sensitive path" $(@D)/compile.log; exit 1; }
	@mv $@.tmp $@

# Each instance replays its own recording on the netlist and fails on an
# output that differs from the RTL. The VCD of its counted window becomes its
# SAIF file and is then deleted.
define replay_rule
$(REPLAY_DIR)/$(1)/$(2).result: $(RECORD_DIR)/$(1).result $(BUILD)/replay/$(call replay_unit,$(2))/replay.vvp \
  dv/gl/replay/vcd_saif.py
	@mkdir -p $$(@D)
	@grep -qx PASS $(RECORD_DIR)/$(1).result || { echo "replay: $(RECORD_DIR)/$(1).result did not pass"; exit 1; }
	@start=$$$$(date +%s); \
	/usr/bin/time -v -o $$(@D)/$(2).mem vvp -n $(BUILD)/replay/$(call replay_unit,$(2))/replay.vvp \
	  +record=$(RECORD_DIR)/$(1)/$(2).hex +window=$(RECORD_DIR)/$(1)/window.txt +vcd=$$(@D)/$(2).vcd \
	  > $$(@D)/$(2).log 2>&1; \
	if grep -q "^replay: PASS" $$(@D)/$(2).log; then echo PASS > $$@; else echo FAIL > $$@; fi; \
	python3 dv/gl/replay/vcd_saif.py --netlist $(call replay_netlist,$(call replay_unit,$(2))) \
	  --liberty $(STDCELL_LIB) $(addprefix --liberty ,$(MACRO_LIBS_TYP)) \
	  $$(@D)/$(2).vcd $$(@D)/$(2).saif >> $$(@D)/$(2).log || echo FAIL > $$@; \
	rm -f $$(@D)/$(2).vcd; \
	echo "$$$$(( $$$$(date +%s) - start ))" > $$(@D)/$(2).time
	@echo "$(1) $(2): $$$$(cat $$@) ($$$$(cat $$(@D)/$(2).time) s, $(GL_HEADERS) headers, netlist replay)"
endef
$(foreach test,$(GL_TESTS),$(foreach instance,$(REPLAY_INSTANCES),$(eval $(call replay_rule,$(test),$(instance)))))

REPLAY_RESULTS := $(foreach test,$(GL_TESTS),$(foreach instance,$(REPLAY_INSTANCES),\
	$(REPLAY_DIR)/$(test)/$(instance).result))

replay: $(REPLAY_RESULTS)
	@for r in $(REPLAY_RESULTS); do echo "  $$(cat $$r)  $$r"; done

.PHONY: record replay

# power-replay: OpenSTA at the typical corner on each unit netlist with the
# SAIF files of its instances' replays, one sta process per unit, summed to
# the top. REPLAY_POWER_UNITS leaves units out, which the sum then lists.
REPLAY_POWER_DIR := $(BUILD)/power_replay/$(GL_HEADERS)
REPLAY_POWER_UNITS ?= $(REPLAY_UNITS)
replay_instances = $(filter $(1) $(1)%,$(REPLAY_INSTANCES))
replay_results = $(foreach test,$(GL_TESTS),$(foreach instance,$(call replay_instances,$(1)),\
	$(REPLAY_DIR)/$(test)/$(instance).result))

$(REPLAY_POWER_DIR)/%.log: $$(call replay_results,$$*) FORCE
	@mkdir -p $(@D)
	@for r in $(call replay_results,$*); do grep -qx PASS $$r || { echo "power: $$r did not pass"; exit 1; }; done
	POWER_UNIT=$* POWER_NETLIST=$(call replay_netlist,$*) POWER_SAIF="$(patsubst %.result,%.saif,$(call replay_results,$*))" \
	  /usr/bin/time -v -o $@.mem sta -no_init -no_splash -exit syn/power_unit.tcl > $@.tmp
	@mv $@.tmp $@

power-replay: $(addprefix $(REPLAY_POWER_DIR)/,$(addsuffix .log,$(REPLAY_POWER_UNITS)))
	set -o pipefail; GL_HEADERS=$(GL_HEADERS) POWER_WINDOWS="$(addprefix $(RECORD_DIR)/,$(addsuffix /window.txt,$(GL_TESTS)))" \
	  POWER_PARTS="$^" sta -no_init -no_splash -exit syn/power_replay_sum.tcl | tee $(REPLAY_POWER_DIR)/power.log

.PHONY: power-replay
