# Unit test of the front end (rtl/frontend), Application configuration.
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/frontend/tests.mk BUILD=build/frontend VERILATOR=verilator run-frontend-unit
# The test is built into $(BUILD)/unit/frontend/<test>/ and its log is written there.
# run-frontend-unit runs every test, prints one line per test and a summary, and fails when
# any test fails or cannot be built.

FRONTEND_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FRONTEND_ROOT_DIR := $(FRONTEND_UNIT_DIR)/../../..

FRONTEND_UNIT_TESTS := tb_elm_frontend

# Shared packages, common cells, then the unit (its own packages first)
FRONTEND_UNIT_PKGS := $(sort $(wildcard $(FRONTEND_ROOT_DIR)/rtl/frontend/*_pkg.sv))
FRONTEND_RTL_FILES := $(FRONTEND_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv \
	$(FRONTEND_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(FRONTEND_ROOT_DIR)/rtl/common/*.sv)) \
	$(FRONTEND_UNIT_PKGS) \
	$(filter-out $(FRONTEND_UNIT_PKGS),$(sort $(wildcard $(FRONTEND_ROOT_DIR)/rtl/frontend/*.sv)))
FRONTEND_TB_FILES := $(FRONTEND_UNIT_DIR)/tb_elm_fe_rvc_ref.sv \
	$(FRONTEND_UNIT_DIR)/tb_elm_fe_program.sv $(FRONTEND_UNIT_DIR)/tb_elm_fe_image.sv \
	$(FRONTEND_UNIT_DIR)/tb_elm_fe_icache.sv \
	$(FRONTEND_UNIT_DIR)/tb_elm_frontend.sv
FRONTEND_UNIT_OUT := $(BUILD)/unit/frontend
FRONTEND_SIM_SEED := 1
FRONTEND_SIM_TIMEOUT := 600

FRONTEND_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
FRONTEND_VFLAGS_RUN := +verilator+rand+reset+2 +verilator+seed+$(FRONTEND_SIM_SEED)

frontend_tb_top = $(or $(FRONTEND_TB_TOP_$(1)),$(1))

define FRONTEND_UNIT_RULES
$(FRONTEND_UNIT_OUT)/$(1)/V$(1): $(FRONTEND_RTL_FILES) $(FRONTEND_TB_FILES) \
		$(FRONTEND_UNIT_DIR)/tests.mk
	@mkdir -p $(FRONTEND_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(FRONTEND_VFLAGS) $(FRONTEND_TB_EXTRA_$(1)) \
		--top-module $(call frontend_tb_top,$(1)) --prefix V$(1) \
		-Mdir $(FRONTEND_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(FRONTEND_RTL_FILES) $(FRONTEND_TB_FILES) \
		> $(FRONTEND_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(FRONTEND_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(FRONTEND_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS <test>".
run-$(1): $(FRONTEND_UNIT_OUT)/$(1)/V$(1)
	@cd $(FRONTEND_UNIT_OUT)/$(1) && \
	timeout $(FRONTEND_SIM_TIMEOUT) ./V$(1) $(FRONTEND_VFLAGS_RUN) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(call frontend_tb_top,$(1))" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(FRONTEND_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(FRONTEND_UNIT_TESTS),$(eval $(call FRONTEND_UNIT_RULES,$(t))))

.PHONY: build-frontend-unit run-frontend-unit
build-frontend-unit: $(addprefix build-,$(FRONTEND_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-frontend-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(FRONTEND_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(FRONTEND_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "frontend unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
