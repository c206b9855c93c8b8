# Unit tests of the rename unit (rtl/rename).
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/rename/tests.mk BUILD=build/rename VERILATOR=verilator run-rename-unit
# Each test is built into $(BUILD)/unit/rename/<test>/ and its log is written there.
# tb_elm_rename_app and tb_elm_rename_mgmt are tb_elm_rename built with CfgSel 0
# (Application) and 1 (Management). run-rename-unit runs both, prints one line per test and a
# summary, and fails when any test fails or cannot be built.

RENAME_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RENAME_ROOT_DIR := $(RENAME_UNIT_DIR)/../../..

RENAME_UNIT_TESTS := tb_elm_rename_app tb_elm_rename_mgmt

# Shared packages, common cells, then the unit (its own packages first)
RENAME_UNIT_PKGS := $(sort $(wildcard $(RENAME_ROOT_DIR)/rtl/rename/*_pkg.sv))
RENAME_RTL_FILES := $(RENAME_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv \
	$(RENAME_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(RENAME_ROOT_DIR)/rtl/common/*.sv)) \
	$(RENAME_UNIT_PKGS) \
	$(filter-out $(RENAME_UNIT_PKGS),$(sort $(wildcard $(RENAME_ROOT_DIR)/rtl/rename/*.sv)))
RENAME_TB_FILES := $(RENAME_UNIT_DIR)/tb_elm_rename_model.sv \
	$(RENAME_UNIT_DIR)/tb_elm_rename_uop_gen.sv $(RENAME_UNIT_DIR)/tb_elm_rename.sv
RENAME_UNIT_OUT := $(BUILD)/unit/rename
RENAME_SIM_SEED := 1
RENAME_SIM_TIMEOUT := 600

RENAME_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
RENAME_VFLAGS_RUN := +verilator+rand+reset+2 +verilator+seed+$(RENAME_SIM_SEED)

RENAME_TB_EXTRA_tb_elm_rename_app := -GCfgSel=0
RENAME_TB_EXTRA_tb_elm_rename_mgmt := -GCfgSel=1
RENAME_TB_TOP := tb_elm_rename

define RENAME_UNIT_RULES
$(RENAME_UNIT_OUT)/$(1)/V$(1): $(RENAME_RTL_FILES) $(RENAME_TB_FILES) \
		$(RENAME_UNIT_DIR)/tests.mk
	@mkdir -p $(RENAME_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(RENAME_VFLAGS) $(RENAME_TB_EXTRA_$(1)) \
		--top-module $(RENAME_TB_TOP) --prefix V$(1) \
		-Mdir $(RENAME_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(RENAME_RTL_FILES) $(RENAME_TB_FILES) \
		> $(RENAME_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(RENAME_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(RENAME_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_rename".
run-$(1): $(RENAME_UNIT_OUT)/$(1)/V$(1)
	@cd $(RENAME_UNIT_OUT)/$(1) && \
	timeout $(RENAME_SIM_TIMEOUT) ./V$(1) $(RENAME_VFLAGS_RUN) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(RENAME_TB_TOP)" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(RENAME_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(RENAME_UNIT_TESTS),$(eval $(call RENAME_UNIT_RULES,$(t))))

.PHONY: build-rename-unit run-rename-unit
build-rename-unit: $(addprefix build-,$(RENAME_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-rename-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(RENAME_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(RENAME_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "rename unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
