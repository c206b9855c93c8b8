# Unit tests of the BIU response timers (rtl/biu/elm_biu_timers.sv) against their reference
# model. Included by the top Makefile, which defines BUILD (build folder) and VERILATOR.
# Standalone, from the repository root:
#   make -f dv/unit/biu_timers/tests.mk BUILD=build/biu_timers VERILATOR=verilator \
#     run-biu_timers-unit
# Each test is built into $(BUILD)/unit/biu_timers/<test>/ and its log is written there.
# tb_elm_biu_timers_app and tb_elm_biu_timers_mgmt are tb_elm_biu_timers built with 16 IDs
# (Application) and 4 IDs (Management). run-biu_timers-unit runs both, prints one line per
# test and a summary, and fails when any test fails or cannot be built.

BIUTM_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BIUTM_ROOT_DIR := $(BIUTM_UNIT_DIR)/../../..

BIUTM_UNIT_TESTS := tb_elm_biu_timers_app tb_elm_biu_timers_mgmt

# Shared packages, common cells, then the unit
BIUTM_RTL_FILES := $(BIUTM_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv \
	$(BIUTM_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(BIUTM_ROOT_DIR)/rtl/common/*.sv)) \
	$(BIUTM_ROOT_DIR)/rtl/biu/elm_biu_timers.sv
BIUTM_TB_FILES := $(BIUTM_UNIT_DIR)/tb_elm_biu_timers_ref.sv \
	$(BIUTM_UNIT_DIR)/tb_elm_biu_timers.sv
BIUTM_UNIT_OUT := $(BUILD)/unit/biu_timers
BIUTM_SIM_SEED := 1
BIUTM_SIM_TIMEOUT := 600

BIUTM_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
BIUTM_VFLAGS_RUN := +verilator+rand+reset+2 +verilator+seed+$(BIUTM_SIM_SEED)

BIUTM_TB_EXTRA_tb_elm_biu_timers_app := -GNumIds=16
BIUTM_TB_EXTRA_tb_elm_biu_timers_mgmt := -GNumIds=4
BIUTM_TB_TOP := tb_elm_biu_timers

define BIUTM_UNIT_RULES
$(BIUTM_UNIT_OUT)/$(1)/V$(1): $(BIUTM_RTL_FILES) $(BIUTM_TB_FILES) \
		$(BIUTM_UNIT_DIR)/tests.mk
	@mkdir -p $(BIUTM_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(BIUTM_VFLAGS) $(BIUTM_TB_EXTRA_$(1)) \
		--top-module $(BIUTM_TB_TOP) --prefix V$(1) \
		-Mdir $(BIUTM_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(BIUTM_RTL_FILES) $(BIUTM_TB_FILES) \
		> $(BIUTM_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(BIUTM_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(BIUTM_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_biu_timers".
run-$(1): $(BIUTM_UNIT_OUT)/$(1)/V$(1)
	@cd $(BIUTM_UNIT_OUT)/$(1) && \
	timeout $(BIUTM_SIM_TIMEOUT) ./V$(1) $(BIUTM_VFLAGS_RUN) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(BIUTM_TB_TOP)" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(BIUTM_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(BIUTM_UNIT_TESTS),$(eval $(call BIUTM_UNIT_RULES,$(t))))

.PHONY: build-biu_timers-unit run-biu_timers-unit
build-biu_timers-unit: $(addprefix build-,$(BIUTM_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-biu_timers-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(BIUTM_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(BIUTM_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "biu_timers unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
