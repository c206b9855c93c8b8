# Functional coverage of the top-level model (run from the repository root):
#   make -f dv/cov/cov.mk BUILD=build/cov VERILATOR=verilator PYTHON=python3 <target>
#   dv-build-cov-app / dv-build-cov-mgmt  the dv-build-app / dv-build-mgmt sources plus
#                                         dv/cov/*.sv, built with --coverage-user into
#                                         $(BUILD)/obj_app or $(BUILD)/obj_mgmt (BUILD must
#                                         be a folder of its own: run_test.py finds the model
#                                         there)
#   cov-report                            runs COV_TESTS on the app model, merges the
#                                         coverage files and prints the report
#   cov-report-mgmt                       the same on the mgmt model
# Variables: BUILD, VERILATOR, PYTHON, COV_TESTS (default: the directed and random tests of
# dv/tests/tests.mk), COV_JOBS (parallel runs), COV_ARGS (more cov_report.py options).

include dv/tests/tests.mk

COV_TESTS ?= $(DV_TESTS)
COV_JOBS ?= 4
COV_ARGS ?=
COV_FILES := $(sort $(wildcard dv/cov/elm_cov_*.sv))
COV_BIND := dv/cov/elm_cov_bind.sv
COV_SV := $(filter-out $(COV_BIND),$(COV_FILES)) $(COV_BIND)
COV_VFLAGS := $(DV_VFLAGS) --coverage-user

.PHONY: dv-build-cov-app dv-build-cov-mgmt cov-report cov-report-mgmt

dv-build-cov-app:
	@mkdir -p $(BUILD)/obj_app
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=0 -Mdir $(BUILD)/obj_app -f $(DV_APP_F) $(DV_TB_FILES) \
	  $(COV_SV) > $(BUILD)/obj_app/build.log 2>&1 || (tail -30 $(BUILD)/obj_app/build.log; exit 1)

dv-build-cov-mgmt:
	@mkdir -p $(BUILD)/obj_mgmt
	$(VERILATOR) $(COV_VFLAGS) -GCfgSel=1 -Mdir $(BUILD)/obj_mgmt -f $(DV_MGMT_F) $(DV_TB_FILES) \
	  $(COV_SV) > $(BUILD)/obj_mgmt/build.log 2>&1 || (tail -30 $(BUILD)/obj_mgmt/build.log; exit 1)

cov-report: dv-build-cov-app
	$(PYTHON) dv/cov/cov_report.py --cfg app --build $(BUILD) --jobs $(COV_JOBS) $(COV_ARGS) \
	  $(COV_TESTS)

cov-report-mgmt: dv-build-cov-mgmt
	$(PYTHON) dv/cov/cov_report.py --cfg mgmt --build $(BUILD) --jobs $(COV_JOBS) $(COV_ARGS) \
	  $(COV_TESTS)
