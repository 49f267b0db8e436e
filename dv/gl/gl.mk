# tb-gl: the top-level testbench with the kmap_stage netlist of make synth in
# all eight stages and the parser, deparser, control unit and top glue in RTL.
# The checkers bound inside the stage units, the scoreboard's stage probes and
# the coverage points are left out.
GL_TB := build/tbgl
GL_NETLIST ?= $(SYN_UNIT_DIR)/kmap_stage.v
GL_CELLS := $(GL_TB)/sg13g2_cells.v
GL_FLAT := $(GL_TB)/kmap_stage_flat.v
GL_TRACE := $(GL_TB)/kmap_stage_trace.v
MACRO_LIBS_TYP := $(foreach m,RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist,\
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(m)_typ_1p20V_25C.lib)
GL_JOBS ?= 2
GL_OPT ?= -O1
# headers of each zonal_load run
GL_HEADERS ?= 400
GL_RUN_DIR := $(BUILD)/testgl/$(GL_HEADERS)
GL_TESTS := zonal_load10 zonal_load100

# yosys writes models of the Liberty cells that Verilator takes. It skips the
# clock gate, whose latch is a state table, so that model is in dv/gl.
$(GL_CELLS): $(STDCELL_LIB)
	@mkdir -p $(@D)
	yosys -q -l $(GL_TB)/cells.log -p "read_liberty -ignore_miss_func $(STDCELL_LIB); opt; write_verilog -noattr $@.tmp"
	mv $@.tmp $@

# Verilator needs more than 11 GB for the 637,000 cell instances of the stage
# netlist, so yosys flattens the cell models into the netlist first. The nets
# keep their names, and dv/gl/saif_pins.py moves their activity back onto the
# cell outputs. The clock gates and memory macros stay instances.
$(GL_FLAT): $(GL_NETLIST) $(GL_CELLS) dv/gl/sg13g2_lgcp_1.v
	/usr/bin/time -v -o $(GL_TB)/flatten.mem yosys -q -l $(GL_TB)/flatten.log -p "read_verilog $(GL_CELLS); proc; \
	  read_verilog -lib dv/gl/sg13g2_lgcp_1.v; read_liberty -lib $(MACRO_LIBS_TYP); read_verilog $(GL_NETLIST); \
	  hierarchy -top kmap_stage; setattr -set keep 1 kmap_stage/w:*; flatten; opt_clean -purge; \
	  write_verilog -noattr $@.tmp"
	mv $@.tmp $@

# Only the nets of the synthesized netlist are traced, not the nodes inside
# the cell models.
$(GL_TRACE): $(GL_FLAT) dv/gl/saif_pins.py
	python3 dv/gl/saif_pins.py --names $< $@.tmp
	mv $@.tmp $@

# The stage netlist is verilated on its own into a protected library, which
# every stage instance of the top calls. Verilated with the top, or as a
# hierarchical block that the top's first pass still reads, it needs more than
# 11 GB. Verilator and gcc run one after the other, because Verilator holds
# its 10 GB while --build compiles. The wrapper gets the SAIF writer of
# dv/gl/kmap_stage_trace.h and the name of the stage module.
GL_LIB := $(GL_TB)/stage
GL_LIB_SV := $(GL_TRACE) dv/gl/sg13g2_lgcp_1.v $(MACROS) $(SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
GL_LIB_FLAGS := --cc --lib-create kmap_stage_gl --output-groups 0 --top-module kmap_stage --trace-saif \
	--x-initial unique --x-initial-edge -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps +define+FUNCTIONAL

$(GL_LIB)/libkmap_stage_gl.a: $(GL_LIB_SV) dv/gl/kmap_stage_trace.h
	@mkdir -p $(GL_LIB)
	/usr/bin/time -v -o $(GL_LIB)/build.mem verilator $(GL_LIB_FLAGS) --Mdir $(GL_LIB) $(GL_LIB_SV) \
	  > $(GL_LIB)/build.log 2>&1 || { tail -40 $(GL_LIB)/build.log; exit 1; }
	sed -i 's|#include "verilated_dpi.h"|#include "verilated_dpi.h"\n#include "kmap_stage_trace.h"|; \
	  s|handlep__V->eval();|kmap_stage_sample(handlep__V);\n        handlep__V->eval();|; \
	  s|return handlep__V;|kmap_stage_add(handlep__V, scopep__V);\n        return handlep__V;|' $(GL_LIB)/kmap_stage_gl.cpp
	sed -i 's|^module kmap_stage_gl (|module kmap_stage (|' $(GL_LIB)/kmap_stage_gl.sv
	cp dv/gl/kmap_stage_trace.h $(GL_LIB)/
	/usr/bin/time -v -o $(GL_LIB)/compile.mem $(MAKE) -C $(GL_LIB) -f Vkmap_stage.mk -j $(GL_JOBS) \
	  OPT_FAST=$(GL_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 > $(GL_LIB)/compile.log 2>&1

GL_SV := dv/tb/kmap_tb.vlt dv/pcap/kmap_pcap_pkg.sv dv/tb/kmap_tb_pkg.sv dv/tb/kmap_axis_if.sv \
	dv/tb/kmap_axil_if.sv dv/tb/kmap_obs_if.sv dv/sva/kmap_top_sva.sv dv/sva/kmap_top_bind.sv dv/tb/tb_top.sv
GL_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-initial-edge \
	-j $(GL_JOBS) --timescale 1ns/1ps --top-module tb_top -o Vtb_top +incdir+rtl/include +incdir+dv/tb \
	+incdir+dv/tests/cases $(TB_DEFINES) +define+KMAP_STAGES=8 +define+KMAP_GL +define+KMAP_SAIF \
	-CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/pcap" \
	-MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 $(TB_NO_PCH) -f tb_opt.mk"

$(GL_TB)/Vtb_top: $(GL_LIB)/libkmap_stage_gl.a dv/gl/gl.f $(TB_DEPS)
	@mkdir -p $(GL_TB)
	@echo '%kmap_prog__Vclpkg__0.o: override OPT_FAST := -O0' > $(GL_TB)/tb_opt.mk
	@start=$$(date +%s); \
	/usr/bin/time -v -o $(GL_TB)/build.mem verilator $(GL_VFLAGS) --Mdir $(GL_TB) -f dv/gl/gl.f \
	  $(GL_LIB)/kmap_stage_gl.sv $(CURDIR)/$(GL_LIB)/libkmap_stage_gl.a $(GL_SV) $(TB_C) \
	  > $(GL_TB)/build.log 2>&1 || { tail -40 $(GL_TB)/build.log; exit 1; }; \
	echo "gate-level testbench build $$(( $$(date +%s) - start )) s" | tee $(GL_TB)/build.time

tb-gl: $(GL_TB)/Vtb_top

# each run writes the activity of its counted window beside its log
$(GL_RUN_DIR)/%.result: $(GL_TB)/Vtb_top
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if /usr/bin/time -v -o $(@D)/$*.mem $(GL_TB)/Vtb_top +test=$* +verilator+seed+$(TEST_SEED) $(TEST_ERROR_ARGS) \
	  $(TEST_ARGS_$*) +zonal_headers=$(GL_HEADERS) +saif=$(@D)/$*.nets.saif > $(@D)/$*.log 2>&1 && \
	  grep -q "^TEST $* PASS" $(@D)/$*.log && ! grep -q "^\[[0-9]*\] %Error" $(@D)/$*.log && \
	  python3 dv/gl/saif_pins.py --netlist $(GL_NETLIST) --cells $(GL_CELLS) --scope kmap_stage \
	    $(@D)/$*.nets.saif $(@D)/$*.saif >> $(@D)/$*.log; then \
	  echo PASS > $@; rm -f $(@D)/$*.nets.saif; else echo FAIL > $@; fi; \
	echo "$$(( $$(date +%s) - start ))" > $(@D)/$*.time
	@echo "$*: $$(cat $@) ($$(cat $(@D)/$*.time) s, $(GL_HEADERS) headers, gate-level stages)"

test-gl: $(addprefix $(GL_RUN_DIR)/,$(addsuffix .result,$(GL_TESTS)))

.PHONY: tb-gl test-gl

# tb-saif: the eight-stage RTL testbench with the SAIF writer of Verilator.
# Its zonal_load runs give the activity of every stage, which
# dv/gl/saif_rtl.py maps onto the register, clock gate and memory macro
# outputs and the input ports of the stage netlist, for make power
# POWER_ACTIVITY=rtl. It is built without coverage.
SAIF_TB := build/tbsaif
SAIF_RUN_DIR := $(BUILD)/testsaif/$(GL_HEADERS)
SAIF_STAGE_SCOPE := tb_top/u_dut/g_stage[%d]/u_stage

$(SAIF_TB)/Vtb_top: $(TB_DEPS) dv/gl/kmap_rtl_saif.cpp
	@mkdir -p $(@D)
	@echo '%kmap_prog__Vclpkg__0.o: override OPT_FAST := -O0' > $(@D)/tb_opt.mk
	@start=$$(date +%s); \
	/usr/bin/time -v -o $(@D)/build.mem verilator $(filter-out $(COV_VFLAGS),$(TB_VFLAGS)) --trace-saif --trace-underscore --Mdir $(@D) \
	  +define+KMAP_STAGES=8 +define+KMAP_SAIF +define+KMAP_SAIF_RTL -f $(TB_RTL_F) -f dv/sva/units/units.f \
	  $(filter-out $(COV_SV),$(TB_SV)) $(TB_C) $(CURDIR)/dv/gl/kmap_rtl_saif.cpp > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "activity testbench build $$(( $$(date +%s) - start )) s" | tee $(@D)/build.time

tb-saif: $(SAIF_TB)/Vtb_top

$(SAIF_RUN_DIR)/%.result: $(SAIF_TB)/Vtb_top $(GL_NETLIST) dv/gl/saif_rtl.py
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if /usr/bin/time -v -o $(@D)/$*.mem $(SAIF_TB)/Vtb_top +test=$* +verilator+seed+$(TEST_SEED) $(TEST_ERROR_ARGS) \
	  $(TEST_ARGS_$*) +zonal_headers=$(GL_HEADERS) +saif=$(@D)/$*.rtl.saif > $(@D)/$*.log 2>&1 && \
	  grep -q "^TEST $* PASS" $(@D)/$*.log && ! grep -q "^\[[0-9]*\] %Error" $(@D)/$*.log && \
	  python3 dv/gl/saif_rtl.py --netlist $(GL_NETLIST) --liberty $(STDCELL_LIB) \
	    $(addprefix --liberty ,$(MACRO_LIBS_TYP)) --scope '$(SAIF_STAGE_SCOPE)' \
	    $(@D)/$*.rtl.saif $(@D)/$*.saif >> $(@D)/$*.log; then \
	  echo PASS > $@; rm -f $(@D)/$*.rtl.saif; else echo FAIL > $@; fi; \
	echo "$$(( $$(date +%s) - start ))" > $(@D)/$*.time
	@echo "$*: $$(cat $@) ($$(cat $(@D)/$*.time) s, $(GL_HEADERS) headers, RTL activity)"

test-saif: $(addprefix $(SAIF_RUN_DIR)/,$(addsuffix .result,$(GL_TESTS)))

.PHONY: tb-saif test-saif
