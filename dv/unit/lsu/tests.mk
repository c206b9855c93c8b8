# Unit tests of the load-store unit (rtl/lsu).
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/lsu/tests.mk BUILD=build/lsu VERILATOR=verilator run-lsu-unit
# Each test is built into $(BUILD)/unit/lsu/<test>/ and its log is written there.
# tb_elm_lsu_app and tb_elm_lsu_mgmt are tb_elm_lsu built with CfgSel 0
# (Application) and 1 (Management). run-lsu-unit runs both, prints one line per test and a
# summary, and fails when any test fails or cannot be built.

LSU_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
LSU_ROOT_DIR := $(LSU_UNIT_DIR)/../../..

LSU_UNIT_TESTS := tb_elm_lsu_app tb_elm_lsu_mgmt

# Shared packages, common cells, then the unit (its own packages first)
LSU_UNIT_PKGS := $(sort $(wildcard $(LSU_ROOT_DIR)/rtl/lsu/*_pkg.sv))
LSU_RTL_FILES := $(LSU_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv \
	$(LSU_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(LSU_ROOT_DIR)/rtl/common/*.sv)) \
	$(LSU_ROOT_DIR)/rtl/mmu/elm_tlb.sv $(LSU_ROOT_DIR)/rtl/mmu/elm_tlb_miss.sv \
	$(LSU_ROOT_DIR)/rtl/mmu/elm_tlb_err.sv $(LSU_ROOT_DIR)/rtl/mmu/elm_mmu_err.sv \
	$(LSU_ROOT_DIR)/rtl/commit/elm_trig_match.sv \
	$(LSU_UNIT_PKGS) \
	$(filter-out $(LSU_UNIT_PKGS),$(sort $(wildcard $(LSU_ROOT_DIR)/rtl/lsu/*.sv)))
LSU_TB_FILES := $(LSU_UNIT_DIR)/tb_elm_lsu_model.sv $(LSU_UNIT_DIR)/tb_elm_lsu_coh.sv \
	$(LSU_UNIT_DIR)/tb_elm_lsu_mmu.sv $(LSU_UNIT_DIR)/tb_elm_lsu_dcache.sv \
	$(LSU_UNIT_DIR)/tb_elm_lsu_dev.sv $(LSU_UNIT_DIR)/tb_elm_lsu.sv
LSU_UNIT_OUT := $(BUILD)/unit/lsu
LSU_SIM_SEED := 1
LSU_SIM_TIMEOUT := 600

LSU_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
LSU_VFLAGS_RUN := +verilator+rand+reset+2 +verilator+seed+$(LSU_SIM_SEED)

LSU_TB_EXTRA_tb_elm_lsu_app := -GCfgSel=0
LSU_TB_EXTRA_tb_elm_lsu_mgmt := -GCfgSel=1
LSU_TB_TOP := tb_elm_lsu

define LSU_UNIT_RULES
$(LSU_UNIT_OUT)/$(1)/V$(1): $(LSU_RTL_FILES) $(LSU_TB_FILES) \
		$(LSU_UNIT_DIR)/tests.mk
	@mkdir -p $(LSU_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(LSU_VFLAGS) $(LSU_TB_EXTRA_$(1)) \
		--top-module $(LSU_TB_TOP) --prefix V$(1) \
		-Mdir $(LSU_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(LSU_RTL_FILES) $(LSU_TB_FILES) \
		> $(LSU_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(LSU_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(LSU_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_lsu".
run-$(1): $(LSU_UNIT_OUT)/$(1)/V$(1)
	@cd $(LSU_UNIT_OUT)/$(1) && \
	timeout $(LSU_SIM_TIMEOUT) ./V$(1) $(LSU_VFLAGS_RUN) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(LSU_TB_TOP)" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(LSU_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(LSU_UNIT_TESTS),$(eval $(call LSU_UNIT_RULES,$(t))))

# Runs of the same binaries with more traffic (plusargs of tb_elm_lsu): D-cache misses and
# refills, snoops of a shared window, device accesses, LR/SC/AMOs, the D-cache's merge-buffer
# timing (stores pending, loads to their rows nacked), branch mispredicts that kill and
# dispatch again the ops after a virtual branch. run-tb_elm_lsu_<cfg>_<kind>
# runs tb_elm_lsu_<cfg> in $(BUILD)/unit/lsu/tb_elm_lsu_<cfg>_<kind>/.
LSU_RUN_ARGS_miss := +lsu_miss
LSU_RUN_ARGS_snoop := +lsu_snoop +lsu_miss +lsu_snoop_per_mille=80
LSU_RUN_ARGS_dev := +lsu_dev +lsu_miss
LSU_RUN_ARGS_amo := +lsu_amo +lsu_miss
LSU_RUN_ARGS_mb := +lsu_mb +lsu_miss
LSU_RUN_ARGS_br := +lsu_br +lsu_mb +lsu_miss +lsu_dev +lsu_amo
LSU_RUN_KINDS := miss snoop dev amo mb br

define LSU_UNIT_RUN_RULES
.PHONY: run-tb_elm_lsu_$(1)_$(2)
run-tb_elm_lsu_$(1)_$(2): $(LSU_UNIT_OUT)/tb_elm_lsu_$(1)/Vtb_elm_lsu_$(1)
	@mkdir -p $(LSU_UNIT_OUT)/tb_elm_lsu_$(1)_$(2)
	@cd $(LSU_UNIT_OUT)/tb_elm_lsu_$(1)_$(2) && \
	timeout $(LSU_SIM_TIMEOUT) ../tb_elm_lsu_$(1)/Vtb_elm_lsu_$(1) $(LSU_VFLAGS_RUN) \
	  $(LSU_RUN_ARGS_$(2)) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(LSU_TB_TOP)" ]; then \
	  echo "PASS tb_elm_lsu_$(1)_$(2)"; \
	else \
	  tail -n 20 sim.log; \
	  echo "FAIL tb_elm_lsu_$(1)_$(2): exit code $$$$rc, see $(LSU_UNIT_OUT)/tb_elm_lsu_$(1)_$(2)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach c,app mgmt,$(foreach k,$(LSU_RUN_KINDS),$(eval $(call LSU_UNIT_RUN_RULES,$(c),$(k)))))

.PHONY: build-lsu-unit run-lsu-unit
build-lsu-unit: $(addprefix build-,$(LSU_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-lsu-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(LSU_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(LSU_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "lsu unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
