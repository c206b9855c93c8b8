# Unit tests of the common cells (rtl/common).
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/common/tests.mk BUILD=build/common VERILATOR=verilator run-common-unit
# Each test is built into $(BUILD)/unit/common/<test>/ and its log is written there.
# run-common-unit runs all tests, prints one line per test and a summary, and fails when any
# test fails or cannot be built.

COMMON_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COMMON_RTL_DIR := $(COMMON_UNIT_DIR)/../../../rtl/common

COMMON_UNIT_TESTS := tb_elm_fifo tb_elm_rr_arb tb_elm_credit_cnt tb_elm_secded tb_elm_age_arb \
	tb_elm_spill_reg tb_elm_ram tb_elm_ram_macro tb_elm_onehot_mux \
	tb_elm_iq_age_matrix tb_elm_iq_src

COMMON_RTL_FILES := $(sort $(wildcard $(COMMON_RTL_DIR)/*.sv))
# Property checkers of dv/formal (concurrent form of the proved properties) and their binds
COMMON_FV_DIR := $(COMMON_UNIT_DIR)/../../formal
# (the checkers of the common cells only: the unit checkers of dv/formal need elm_pkg and are
# bound into their units)
COMMON_FV_CELLS := age_arb credit_cnt fifo iq_age_matrix onehot_mux rr_arb secded spill_reg
COMMON_FV_FILES := $(COMMON_FV_DIR)/elm_queue_model.sv \
	$(foreach c,$(COMMON_FV_CELLS),$(COMMON_FV_DIR)/elm_$(c)_props.sv) \
	$(COMMON_FV_DIR)/elm_common_props_bind.sv
COMMON_UNIT_OUT := $(BUILD)/unit/common
COMMON_SIM_SEED := 1
COMMON_SIM_TIMEOUT := 600

COMMON_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
COMMON_VFLAGS_RUN := +verilator+rand+reset+2 +verilator+seed+$(COMMON_SIM_SEED)

# Sources and options that differ from <test>.sv (tb_elm_ram_macro is tb_elm_ram built with
# the ASAP7 macro view of the RAMs and the behavioral macro stubs)
COMMON_TB_SRC_tb_elm_ram_macro := $(COMMON_UNIT_DIR)/asap7_macro_stubs.sv \
	$(COMMON_UNIT_DIR)/tb_elm_ram.sv
COMMON_TB_EXTRA_tb_elm_ram_macro := +define+ELM_ASAP7_MACROS
COMMON_TB_TOP_tb_elm_ram_macro := tb_elm_ram
# The issue-queue age matrix (rtl/issue) with its checker of dv/formal bound to it
COMMON_TB_SRC_tb_elm_iq_age_matrix := $(COMMON_UNIT_DIR)/../../../rtl/issue/elm_iq_age_matrix.sv \
	$(COMMON_UNIT_DIR)/../../formal/elm_iq_age_matrix_props_bind.sv \
	$(COMMON_UNIT_DIR)/tb_elm_iq_age_matrix.sv
# One issue-queue entry source (rtl/issue), with the shared packages it uses
COMMON_TB_SRC_tb_elm_iq_src := $(COMMON_UNIT_DIR)/../../../rtl/pkg/elm_isa_pkg.sv \
	$(COMMON_UNIT_DIR)/../../../rtl/pkg/elm_pkg.sv \
	$(COMMON_UNIT_DIR)/../../../rtl/issue/elm_iq_src.sv $(COMMON_UNIT_DIR)/tb_elm_iq_src.sv
# The SECDED pair check is bound into the SECDED test itself.
COMMON_TB_SRC_tb_elm_secded := $(COMMON_UNIT_DIR)/tb_elm_secded.sv \
	$(COMMON_UNIT_DIR)/../../formal/elm_secded_props_bind.sv

common_tb_src = $(or $(COMMON_TB_SRC_$(1)),$(COMMON_UNIT_DIR)/$(1).sv)
common_tb_top = $(or $(COMMON_TB_TOP_$(1)),$(1))

define COMMON_UNIT_RULES
$(COMMON_UNIT_OUT)/$(1)/V$(1): $(COMMON_RTL_FILES) $(COMMON_FV_FILES) \
		$(call common_tb_src,$(1)) $(COMMON_UNIT_DIR)/tests.mk
	@mkdir -p $(COMMON_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(COMMON_VFLAGS) $(COMMON_TB_EXTRA_$(1)) \
		--top-module $(call common_tb_top,$(1)) --prefix V$(1) \
		-Mdir $(COMMON_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(COMMON_RTL_FILES) $(COMMON_FV_FILES) $(call common_tb_src,$(1)) \
		> $(COMMON_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(COMMON_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(COMMON_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS <test>".
run-$(1): $(COMMON_UNIT_OUT)/$(1)/V$(1)
	@cd $(COMMON_UNIT_OUT)/$(1) && \
	timeout $(COMMON_SIM_TIMEOUT) ./V$(1) $(COMMON_VFLAGS_RUN) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(call common_tb_top,$(1))" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(COMMON_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(COMMON_UNIT_TESTS),$(eval $(call COMMON_UNIT_RULES,$(t))))

.PHONY: build-common-unit run-common-unit
build-common-unit: $(addprefix build-,$(COMMON_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-common-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(COMMON_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(COMMON_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "common unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
