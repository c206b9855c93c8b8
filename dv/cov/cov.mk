# Coverage models of the top-level testbench (run from the repository root; `make coverage`
# calls these, then dv/cov/cov_report.py):
#   make -f dv/cov/cov.mk BUILD=build/coverage VERILATOR=verilator <target>
#   dv-build-cov-app / dv-build-cov-mgmt  the dv-build-app / dv-build-mgmt sources plus
#                                         dv/cov/*.sv and the unit property checkers of
#                                         dv/formal (concurrent form, bound into their
#                                         units), built with --coverage-line and
#                                         --coverage-user into $(BUILD)/obj_app or
#                                         $(BUILD)/obj_mgmt (BUILD must be a folder of its
#                                         own: run_test.py finds the model there)
# Variables: BUILD, VERILATOR, COV_BUILD_JOBS (Verilator build threads), COV_OPT (the C++
# of the evaluation code), COV_OPT_SLOW (the C++ of construction and initial code).

include dv/tests/tests.mk

COV_BUILD_JOBS ?= 4
COV_FILES := $(sort $(wildcard dv/cov/elm_cov_*.sv))
COV_BIND := dv/cov/elm_cov_bind.sv
COV_SV := $(filter-out $(COV_BIND),$(COV_FILES)) $(COV_BIND)
# The unit proofs' properties as concurrent assertions in the top-level model: free list,
# ROB, snoop responder, safety records and BIU (each checker file, then its bind)
FV_UNITS := rename_freelist rob dcache_snoop safety_records biu
COV_SV += $(foreach u,$(FV_UNITS),dv/formal/elm_$(u)_props.sv dv/formal/elm_$(u)_props_bind.sv)
# Line and branch coverage of the RTL (--coverage-line) plus the covergroups and cover
# properties (--coverage-user). The instrumented model is about twice the C++ of the plain
# one; its evaluation code is compiled with COV_OPT (default -O0: the build is several times
# faster, the runs slower, which pays off for short runs; -O1 for a long selection), its
# construction and initial code (Verilator's __Slow files, run once) with COV_OPT_SLOW.
COV_OPT ?= -O0
COV_OPT_SLOW ?= -O0
COV_VFLAGS := $(subst -j $(DV_VJOBS),-j $(COV_BUILD_JOBS),$(DV_VFLAGS)) --coverage-line --coverage-user \
              -MAKEFLAGS OPT_FAST=$(COV_OPT) -MAKEFLAGS OPT_SLOW=$(COV_OPT_SLOW)

.PHONY: dv-build-cov-app dv-build-cov-mgmt

dv-build-cov-app:
	@mkdir -p $(BUILD)/obj_app
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=0 -Mdir $(BUILD)/obj_app -f $(DV_APP_F) $(DV_TB_FILES) \
	  $(COV_SV) > $(BUILD)/obj_app/build.log 2>&1 || (tail -30 $(BUILD)/obj_app/build.log; exit 1)

dv-build-cov-mgmt:
	@mkdir -p $(BUILD)/obj_mgmt
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=1 -Mdir $(BUILD)/obj_mgmt -f $(DV_MGMT_F) $(DV_TB_FILES) \
	  $(COV_SV) > $(BUILD)/obj_mgmt/build.log 2>&1 || (tail -30 $(BUILD)/obj_mgmt/build.log; exit 1)
