# Unit tests of the L1 data cache (rtl/dcache).
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/dcache/tests.mk BUILD=build/dcache VERILATOR=verilator run-dcache-unit
# Each test is built into $(BUILD)/unit/dcache/<test>/ and its log is written there.
# tb_elm_dcache_app and tb_elm_dcache_mgmt are tb_elm_dcache built with CfgSel 0 (Application)
# and 1 (Management); tb_elm_dcache_app_s2 is the Application build on a second seed.
# tb_elm_dcache_atomic_app and _mgmt are tb_elm_dcache_atomic (the atomic ports) likewise,
# tb_elm_dcache_coh_app and _mgmt the memory scoreboard under snoops, tb_elm_dcache_ecc_app
# and _mgmt the error handling with injected faults, tb_elm_dcache_dead_app and _mgmt the
# loads dropped at M2 (ld_tag_i valid low).
# run-dcache-unit runs all tests, prints one line per test and a summary, and fails when any
# test fails or cannot be built.

DCACHE_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DCACHE_ROOT_DIR := $(DCACHE_UNIT_DIR)/../../..

DCACHE_UNIT_TESTS := tb_elm_dcache_app tb_elm_dcache_mgmt tb_elm_dcache_app_s2 \
	tb_elm_dcache_atomic_app tb_elm_dcache_atomic_mgmt tb_elm_dcache_coh_app tb_elm_dcache_coh_mgmt \
	tb_elm_dcache_ecc_app tb_elm_dcache_ecc_mgmt tb_elm_dcache_dead_app tb_elm_dcache_dead_mgmt

DCACHE_RTL_FILES := $(DCACHE_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(DCACHE_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(DCACHE_ROOT_DIR)/rtl/common/*.sv)) \
	$(sort $(wildcard $(DCACHE_ROOT_DIR)/rtl/dcache/*.sv))
DCACHE_TB_FILES := $(DCACHE_UNIT_DIR)/tb_elm_dcache.sv $(DCACHE_UNIT_DIR)/tb_elm_dcache_atomic.sv \
	$(DCACHE_UNIT_DIR)/tb_elm_dcache_coh.sv $(DCACHE_UNIT_DIR)/tb_elm_dcache_ecc.sv \
	$(DCACHE_UNIT_DIR)/tb_elm_dcache_dead.sv
DCACHE_UNIT_OUT := $(BUILD)/unit/dcache
DCACHE_SIM_TIMEOUT := 600

DCACHE_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
DCACHE_VFLAGS_RUN := +verilator+rand+reset+2

DCACHE_TB_EXTRA_tb_elm_dcache_app := -GCfgSel=0
DCACHE_TB_EXTRA_tb_elm_dcache_mgmt := -GCfgSel=1
DCACHE_TB_EXTRA_tb_elm_dcache_app_s2 := -GCfgSel=0
DCACHE_RUN_ARGS_tb_elm_dcache_app := +verilator+seed+1
DCACHE_RUN_ARGS_tb_elm_dcache_mgmt := +verilator+seed+2
DCACHE_RUN_ARGS_tb_elm_dcache_app_s2 := +verilator+seed+3
DCACHE_TB_EXTRA_tb_elm_dcache_atomic_app := -GCfgSel=0
DCACHE_TB_EXTRA_tb_elm_dcache_atomic_mgmt := -GCfgSel=1
DCACHE_RUN_ARGS_tb_elm_dcache_atomic_app := +verilator+seed+4
DCACHE_RUN_ARGS_tb_elm_dcache_atomic_mgmt := +verilator+seed+5
DCACHE_TB_EXTRA_tb_elm_dcache_coh_app := -GCfgSel=0
DCACHE_TB_EXTRA_tb_elm_dcache_coh_mgmt := -GCfgSel=1
DCACHE_RUN_ARGS_tb_elm_dcache_coh_app := +verilator+seed+6
DCACHE_RUN_ARGS_tb_elm_dcache_coh_mgmt := +verilator+seed+7
DCACHE_TB_TOP_tb_elm_dcache_coh_app := tb_elm_dcache_coh
DCACHE_TB_TOP_tb_elm_dcache_coh_mgmt := tb_elm_dcache_coh
DCACHE_TB_EXTRA_tb_elm_dcache_ecc_app := -GCfgSel=0
DCACHE_TB_EXTRA_tb_elm_dcache_ecc_mgmt := -GCfgSel=1
DCACHE_RUN_ARGS_tb_elm_dcache_ecc_app := +verilator+seed+8
DCACHE_RUN_ARGS_tb_elm_dcache_ecc_mgmt := +verilator+seed+9
DCACHE_TB_TOP_tb_elm_dcache_ecc_app := tb_elm_dcache_ecc
DCACHE_TB_TOP_tb_elm_dcache_ecc_mgmt := tb_elm_dcache_ecc
DCACHE_TB_EXTRA_tb_elm_dcache_dead_app := -GCfgSel=0
DCACHE_TB_EXTRA_tb_elm_dcache_dead_mgmt := -GCfgSel=1
DCACHE_RUN_ARGS_tb_elm_dcache_dead_app := +verilator+seed+10
DCACHE_RUN_ARGS_tb_elm_dcache_dead_mgmt := +verilator+seed+11
DCACHE_TB_TOP_tb_elm_dcache_dead_app := tb_elm_dcache_dead
DCACHE_TB_TOP_tb_elm_dcache_dead_mgmt := tb_elm_dcache_dead
DCACHE_TB_TOP := tb_elm_dcache
DCACHE_TB_TOP_tb_elm_dcache_atomic_app := tb_elm_dcache_atomic
DCACHE_TB_TOP_tb_elm_dcache_atomic_mgmt := tb_elm_dcache_atomic

define DCACHE_UNIT_RULES
$(DCACHE_UNIT_OUT)/$(1)/V$(1): $(DCACHE_RTL_FILES) $(DCACHE_TB_FILES) $(DCACHE_UNIT_DIR)/tests.mk
	@mkdir -p $(DCACHE_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(DCACHE_VFLAGS) $(DCACHE_TB_EXTRA_$(1)) \
		--top-module $(or $(DCACHE_TB_TOP_$(1)),$(DCACHE_TB_TOP)) --prefix V$(1) \
		-Mdir $(DCACHE_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(DCACHE_RTL_FILES) $(DCACHE_TB_FILES) \
		> $(DCACHE_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(DCACHE_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(DCACHE_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_dcache".
run-$(1): $(DCACHE_UNIT_OUT)/$(1)/V$(1)
	@cd $(DCACHE_UNIT_OUT)/$(1) && \
	timeout $(DCACHE_SIM_TIMEOUT) ./V$(1) $(DCACHE_VFLAGS_RUN) $(DCACHE_RUN_ARGS_$(1)) \
	  > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(or $(DCACHE_TB_TOP_$(1)),$(DCACHE_TB_TOP))" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(DCACHE_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(DCACHE_UNIT_TESTS),$(eval $(call DCACHE_UNIT_RULES,$(t))))

.PHONY: build-dcache-unit run-dcache-unit
build-dcache-unit: $(addprefix build-,$(DCACHE_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-dcache-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(DCACHE_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(DCACHE_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "dcache unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
