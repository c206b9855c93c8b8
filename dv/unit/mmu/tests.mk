# Unit tests of the MMU (rtl/mmu): elm_mmu with an ITLB and a DTLB against the reference model.
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/mmu/tests.mk BUILD=build/mmu VERILATOR=verilator run-mmu-unit
# Each test is built into $(BUILD)/unit/mmu/<test>/ and its log is written there.
# tb_elm_mmu_app and tb_elm_mmu_mgmt are tb_elm_mmu built with CfgSel 0 (Application) and 1
# (Management); tb_elm_mmu_app_s2 is the Application build on a second seed. run-mmu-unit
# runs all tests, prints one line per test and a summary, and fails when any test fails or
# cannot be built.

MMU_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MMU_ROOT_DIR := $(MMU_UNIT_DIR)/../../..

MMU_UNIT_TESTS := tb_elm_mmu_app tb_elm_mmu_mgmt tb_elm_mmu_app_s2

MMU_RTL_FILES := $(MMU_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(MMU_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(MMU_ROOT_DIR)/rtl/common/*.sv)) \
	$(sort $(wildcard $(MMU_ROOT_DIR)/rtl/mmu/*.sv))
MMU_TB_FILES := $(MMU_UNIT_DIR)/tb_elm_mmu_mem.sv $(MMU_UNIT_DIR)/tb_elm_mmu_ref.sv \
	$(MMU_UNIT_DIR)/tb_elm_mmu_err_ref.sv \
	$(MMU_UNIT_DIR)/tb_elm_mmu_ptgen.sv $(MMU_UNIT_DIR)/tb_elm_mmu_err_check.sv \
	$(MMU_UNIT_DIR)/tb_elm_mmu_arb_check.sv \
	$(MMU_UNIT_DIR)/tb_elm_mmu.sv
MMU_UNIT_OUT := $(BUILD)/unit/mmu
MMU_SIM_TIMEOUT := 600

# The testbench upsets two stored DTLB parity bits with force and release (the dual-pipe
# parity round): Verilator counts the release as a second driver of that flop.
MMU_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-MULTIDRIVEN
MMU_VFLAGS_RUN := +verilator+rand+reset+2

MMU_TB_EXTRA_tb_elm_mmu_app := -GCfgSel=0
MMU_TB_EXTRA_tb_elm_mmu_mgmt := -GCfgSel=1
MMU_TB_EXTRA_tb_elm_mmu_app_s2 := -GCfgSel=0
MMU_RUN_ARGS_tb_elm_mmu_app := +verilator+seed+1
MMU_RUN_ARGS_tb_elm_mmu_mgmt := +verilator+seed+2
MMU_RUN_ARGS_tb_elm_mmu_app_s2 := +verilator+seed+3
MMU_TB_TOP := tb_elm_mmu

define MMU_UNIT_RULES
$(MMU_UNIT_OUT)/$(1)/V$(1): $(MMU_RTL_FILES) $(MMU_TB_FILES) $(MMU_UNIT_DIR)/tests.mk
	@mkdir -p $(MMU_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(MMU_VFLAGS) $(MMU_TB_EXTRA_$(1)) \
		--top-module $(MMU_TB_TOP) --prefix V$(1) \
		-Mdir $(MMU_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(MMU_RTL_FILES) $(MMU_TB_FILES) \
		> $(MMU_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(MMU_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(MMU_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_mmu".
run-$(1): $(MMU_UNIT_OUT)/$(1)/V$(1)
	@cd $(MMU_UNIT_OUT)/$(1) && \
	timeout $(MMU_SIM_TIMEOUT) ./V$(1) $(MMU_VFLAGS_RUN) $(MMU_RUN_ARGS_$(1)) \
	  > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(MMU_TB_TOP)" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(MMU_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(MMU_UNIT_TESTS),$(eval $(call MMU_UNIT_RULES,$(t))))

.PHONY: build-mmu-unit run-mmu-unit
build-mmu-unit: $(addprefix build-,$(MMU_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-mmu-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(MMU_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(MMU_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "mmu unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
