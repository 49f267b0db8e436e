# Line, branch and cover point collection is built into every testbench, so
# make test leaves one coverage file per run beside its log. COVERAGE=0 builds
# without it.
COVERAGE ?= 1
COV_SV := $(wildcard dv/sva/cov/*_cov.sv) dv/sva/cov/kmap_cov_bind.sv
COV_VLT := dv/coverage/coverage.vlt
COV_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COV_VLT))
cov_run = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1).cov.dat)
COV_UNIT := $(COV_VFLAGS) $(if $(filter 1,$(COVERAGE)),$(COV_SV))
