# Top-level testbench targets (included by the repository Makefile; usable alone with
#   make -f dv/tests/tests.mk BUILD=build/dv VERILATOR=verilator PYTHON=python3 <target>).
# Run from the repository root. Variables: BUILD (build folder), VERILATOR, PYTHON.
#   dv-build-app / dv-build-mgmt  Verilator model of tb_elm_core per configuration
#   dv-build-app_tage             ... of the Application configuration with TAGE
#   dv-build-mgmt_tc              ... of the Management configuration with Cfg.Tcontrol set
#   dv-test-app / dv-test-mgmt    whole top-level suite on one configuration
#   dv-test                       both configurations
#   dv-spike-selftest             every test on Spike alone, plus the AXI BFM self-test
# Each test prints one "PASS <name>" / "FAIL <name>: reason" line; a summary line
# "dv: N passed, N failed" follows and the target fails if any test failed.

BUILD ?= build/dv
VERILATOR ?= verilator
PYTHON ?= python3

DV_DIRECTED := isa_alu isa_branch isa_ldst isa_muldiv isa_rvc csr_trap \
               perf_sort_hash perf_stream perf_load_use perf_mispredict
DV_RANDOM := rand_1 rand_2 rand_3 rand_4 rand_5 rand_6
DV_FP := isa_fp isa_fp_state perf_daxpy rand_fp_1 rand_fp_2 rand_fp_3 rand_fp_4
DV_TESTS := $(DV_DIRECTED) $(DV_RANDOM) $(DV_FP)

DV_APP_F ?= rtl/elm_core_app.f
DV_MGMT_F ?= rtl/elm_core_mgmt.f
DV_APP_TAGE_F ?= rtl/elm_core_app_tage.f
# TAGE override and F3-correction counts (app_tage model only)
DV_TAGE_PROBE_FILES := dv/unit/tage/elm_tage_probe.sv dv/unit/tage/elm_tage_probe_bind.sv
DV_BFM_FILES := dv/tb/elm_coh_pkg.sv dv/bfm/elm_axi_mem_bfm.sv dv/bfm/elm_snoop_bfm.sv dv/bfm/elm_irq_bfm.sv \
                dv/bfm/elm_safety_bfm.sv dv/bfm/elm_dmi_bfm.sv
DV_TB_FILES := $(DV_BFM_FILES) dv/tb/elm_commit_monitor.sv dv/tb/elm_commit_monitor_bind.sv \
               dv/tb/elm_perf_probe.sv dv/tb/elm_perf_probe_cpi.sv \
               dv/tb/elm_perf_probe_fe.sv dv/tb/elm_perf_probe_misp.sv \
               dv/tb/elm_perf_probe_bind.sv \
               dv/tb/elm_safety_probe.sv dv/tb/elm_safety_probe_bind.sv \
               dv/tb/elm_lsu_probe.sv dv/tb/elm_lsu_probe_bind.sv \
               dv/tb/elm_lsu_replay_probe.sv dv/tb/elm_dc_nack_probe.sv \
               dv/tb/elm_lsu_replay_probe_bind.sv \
               dv/tb/elm_coh_probe.sv dv/tb/elm_coh_checker.sv dv/tb/elm_coh_bind.sv \
               dv/tb/elm_dcache_probe.sv dv/tb/elm_dcache_probe_bind.sv \
               dv/tb/elm_mmu_probe.sv dv/tb/elm_mmu_probe_bind.sv \
               dv/tb/elm_dbg_probe.sv dv/tb/elm_dbg_probe_bind.sv \
               dv/tb/elm_icache_probe.sv dv/tb/elm_icache_probe_bind.sv \
               dv/tb/elm_fp_probe.sv dv/tb/elm_fp_probe_bind.sv dv/tb/tb_elm_core.sv
# Build threads of a core model (0: every core of the machine)
DV_VJOBS ?= 0
# C++ optimisation of the models' evaluation code (Verilator's default: -Os): -O1 takes 17 %
# (Management) to 38 % (Application) less build CPU time at the same simulation speed
# (doc/testbench.rst, section Running the suite); DV_VEXTRA: further Verilator options
DV_OPT_FAST ?= -O1
DV_VEXTRA ?=
DV_VOPT := -MAKEFLAGS OPT_FAST=$(DV_OPT_FAST) $(DV_VEXTRA)
DV_VFLAGS := --binary --timing --assert --timescale 1ps/1ps -Irtl/pkg -Irtl/common -Idv/bfm \
             --top-module tb_elm_core -o Vtb_elm_core -j $(DV_VJOBS) \
             --x-assign unique --x-initial unique $(DV_VOPT)
# the repository package (with elm_isa_pkg first), else a private copy in the build folder
DV_SELFTEST_PKG ?= $(if $(wildcard rtl/pkg/elm_pkg.sv),rtl/pkg/elm_isa_pkg.sv rtl/pkg/elm_pkg.sv,\
                   $(BUILD)/pkg/elm_pkg.sv)
DV_SELFTEST_FILES := dv/bfm/elm_axi_mem_bfm.sv dv/tb/elm_axi_rand_master.sv \
                     dv/tb/tb_axi_bfm_selftest.sv
DV_SELFTEST_ARGS := +axi_slverr_lo=90000000 +axi_slverr_hi=90001000

.PHONY: dv-build-app dv-build-mgmt dv-build-app_tage dv-build-mgmt_tc dv-test-app dv-test-mgmt dv-test dv-spike-selftest \
        dv-bfm-selftest

dv-build-app:
	@mkdir -p $(BUILD)/obj_app
	$(VERILATOR) $(DV_VFLAGS) -GCfgSel=0 -Mdir $(BUILD)/obj_app -f $(DV_APP_F) $(DV_TB_FILES) \
	  > $(BUILD)/obj_app/build.log 2>&1 || (tail -30 $(BUILD)/obj_app/build.log; exit 1)

dv-build-app_tage:
	@mkdir -p $(BUILD)/obj_app_tage
	$(VERILATOR) $(DV_VFLAGS) -GCfgSel=2 -Mdir $(BUILD)/obj_app_tage -f $(DV_APP_TAGE_F) \
	  $(DV_TB_FILES) $(DV_TAGE_PROBE_FILES) > $(BUILD)/obj_app_tage/build.log 2>&1 || \
	  (tail -30 $(BUILD)/obj_app_tage/build.log; exit 1)

dv-build-mgmt:
	@mkdir -p $(BUILD)/obj_mgmt
	$(VERILATOR) $(DV_VFLAGS) -GCfgSel=1 -Mdir $(BUILD)/obj_mgmt -f $(DV_MGMT_F) $(DV_TB_FILES) \
	  > $(BUILD)/obj_mgmt/build.log 2>&1 || (tail -30 $(BUILD)/obj_mgmt/build.log; exit 1)

# Test configuration: Management with the Sdtrig tcontrol register (tb_elm_core CfgSel 3)
dv-build-mgmt_tc:
	@mkdir -p $(BUILD)/obj_mgmt_tc
	$(VERILATOR) $(DV_VFLAGS) -GCfgSel=3 -Mdir $(BUILD)/obj_mgmt_tc -f $(DV_MGMT_F) \
	  $(DV_TB_FILES) > $(BUILD)/obj_mgmt_tc/build.log 2>&1 || \
	  (tail -30 $(BUILD)/obj_mgmt_tc/build.log; exit 1)

# $(1): configuration (app or mgmt)
define dv_run_suite
	@pass=0; fail=0; \
	for t in $(DV_TESTS); do \
	  if $(PYTHON) dv/scripts/run_test.py --cfg $(1) --build $(BUILD) $$t \
	       > $(BUILD)/run_$(1)_$$t.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/run_$(1)_$$t.log | tail -1 \
	    || echo "FAIL $$t: no result line (see $(BUILD)/run_$(1)_$$t.log)"; \
	done; \
	echo "dv-$(1): $$pass passed, $$fail failed"; test $$fail -eq 0
endef

dv-test-app: dv-build-app
	@mkdir -p $(BUILD)
	$(call dv_run_suite,app)

dv-test-mgmt: dv-build-mgmt
	@mkdir -p $(BUILD)
	$(call dv_run_suite,mgmt)

dv-test: dv-test-app dv-test-mgmt

dv-bfm-selftest:
	@mkdir -p $(BUILD)/selftest
	@for f in $(DV_SELFTEST_PKG); do test -f $$f || \
	  { echo "FAIL dv-bfm-selftest: $$f missing"; exit 1; }; done
	$(VERILATOR) --binary --timing --assert --timescale 1ps/1ps -Irtl/pkg \
	  --top-module tb_axi_bfm_selftest \
	  -Mdir $(BUILD)/selftest/obj -o Vtb_axi_bfm_selftest -j 0 \
	  $(DV_SELFTEST_PKG) $(DV_SELFTEST_FILES) > $(BUILD)/selftest/build.log 2>&1 \
	  || (tail -30 $(BUILD)/selftest/build.log; echo "FAIL dv-bfm-selftest: build"; exit 1)

dv-spike-selftest: dv-bfm-selftest
	@pass=0; fail=0; \
	$(PYTHON) dv/scripts/find_spike.py > /dev/null || exit 1; \
	for t in $(DV_TESTS); do \
	  if $(PYTHON) dv/scripts/run_test.py --spike-only --build $(BUILD) $$t \
	       > $(BUILD)/spike_$$t.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/spike_$$t.log | tail -1 \
	    || echo "FAIL $$t: no result line (see $(BUILD)/spike_$$t.log)"; \
	done; \
	for s in 1 2 3; do \
	  n=axi_bfm_random_s$$s; \
	  if $(BUILD)/selftest/obj/Vtb_axi_bfm_selftest +seed=$$s +test=$$n $(DV_SELFTEST_ARGS) \
	       > $(BUILD)/selftest/$$n.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/selftest/$$n.log | tail -1 \
	    || echo "FAIL $$n: no result line (see $(BUILD)/selftest/$$n.log)"; \
	  n=axi_bfm_fixed_latency_s$$s; \
	  if $(BUILD)/selftest/obj/Vtb_axi_bfm_selftest +seed=$$s +test=$$n +axi_fixed_latency=30 \
	       $(DV_SELFTEST_ARGS) > $(BUILD)/selftest/$$n.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	  grep -E '^(PASS|FAIL) ' $(BUILD)/selftest/$$n.log | tail -1 \
	    || echo "FAIL $$n: no result line (see $(BUILD)/selftest/$$n.log)"; \
	done; \
	echo "dv-spike-selftest: $$pass passed, $$fail failed"; test $$fail -eq 0

# Split-lock lockstep top (tb_elm_lockstep on elm_lockstep, two cores of one configuration):
#   dv-build-lockstep-app / dv-build-lockstep-mgmt  Verilator model per configuration
#   (run_test.py --tb lockstep runs a program on it)
DV_LS_TB_FILES := $(DV_BFM_FILES) dv/tb/elm_ls_commit_log.sv dv/tb/tb_elm_lockstep.sv
DV_LS_VFLAGS := --binary --timing --assert --timescale 1ps/1ps -Irtl/pkg -Irtl/common -Idv/bfm \
                --top-module tb_elm_lockstep -o Vtb_elm_lockstep -j $(DV_VJOBS) \
                --x-assign unique --x-initial unique $(DV_VOPT)

.PHONY: dv-build-lockstep-app dv-build-lockstep-mgmt

dv-build-lockstep-app:
	@mkdir -p $(BUILD)/obj_ls_app
	$(VERILATOR) $(DV_LS_VFLAGS) -GCfgSel=0 -Mdir $(BUILD)/obj_ls_app -f rtl/elm_lockstep_app.f \
	  $(DV_LS_TB_FILES) > $(BUILD)/obj_ls_app/build.log 2>&1 \
	  || (tail -30 $(BUILD)/obj_ls_app/build.log; exit 1)

dv-build-lockstep-mgmt:
	@mkdir -p $(BUILD)/obj_ls_mgmt
	$(VERILATOR) $(DV_LS_VFLAGS) -GCfgSel=1 -Mdir $(BUILD)/obj_ls_mgmt -f rtl/elm_lockstep_mgmt.f \
	  $(DV_LS_TB_FILES) > $(BUILD)/obj_ls_mgmt/build.log 2>&1 \
	  || (tail -30 $(BUILD)/obj_ls_mgmt/build.log; exit 1)
