# Unit tests of the bus interface unit (rtl/biu).
# Included by the top Makefile, which defines BUILD (build folder) and VERILATOR (command).
# Standalone, from the repository root:
#   make -f dv/unit/biu/tests.mk BUILD=build/biu VERILATOR=verilator run-biu-unit
# Each test is built into $(BUILD)/unit/biu/<test>/ and its log is written there.
# tb_elm_biu_app and tb_elm_biu_mgmt are tb_elm_biu built with CfgSel 0 (Application, 16 IDs)
# and 1 (Management, 4 IDs); tb_elm_biu_app_bp is the Application build run with heavy
# back-pressure, long latencies and whole (not interleaved) bursts. The error ranges given
# to the AXI memory model are read by the testbench too. run-biu-unit runs all tests, prints
# one line per test and a summary, and fails when any test fails or cannot be built.

BIU_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BIU_ROOT_DIR := $(BIU_UNIT_DIR)/../../..

BIU_UNIT_TESTS := tb_elm_biu_app tb_elm_biu_mgmt tb_elm_biu_app_bp

BIU_RTL_FILES := $(BIU_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(BIU_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(sort $(wildcard $(BIU_ROOT_DIR)/rtl/common/*.sv)) \
	$(sort $(wildcard $(BIU_ROOT_DIR)/rtl/biu/*.sv))
BIU_TB_FILES := $(BIU_ROOT_DIR)/dv/bfm/elm_axi_mem_bfm.sv $(BIU_UNIT_DIR)/tb_elm_biu_axi_mon.sv \
	$(BIU_UNIT_DIR)/tb_elm_biu.sv
BIU_UNIT_OUT := $(BUILD)/unit/biu
BIU_SIM_TIMEOUT := 600

BIU_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
BIU_VFLAGS_RUN := +verilator+rand+reset+2
# Error ranges of the memory model ([lo, hi), hex): SLVERR on the top 256 bytes of the device
# window and the first 16 lines of the line window, DECERR on the first 128 device bytes
BIU_ERR_ARGS := +axi_slverr_lo=7FFFFF00 +axi_slverr_hi=80000400 \
	+axi_decerr_lo=7FFFFC00 +axi_decerr_hi=7FFFFC80

BIU_TB_EXTRA_tb_elm_biu_app := -GCfgSel=0
BIU_TB_EXTRA_tb_elm_biu_mgmt := -GCfgSel=1
BIU_TB_EXTRA_tb_elm_biu_app_bp := -GCfgSel=0
BIU_RUN_ARGS_tb_elm_biu_app := +verilator+seed+1 +seed=1 +axi_lat_min=1 +axi_lat_max=24 \
	+axi_bp_pct=25 +axi_gap_pct=20
BIU_RUN_ARGS_tb_elm_biu_mgmt := +verilator+seed+2 +seed=2 +axi_lat_min=1 +axi_lat_max=24 \
	+axi_bp_pct=25 +axi_gap_pct=20
BIU_RUN_ARGS_tb_elm_biu_app_bp := +verilator+seed+3 +seed=3 +axi_lat_min=8 +axi_lat_max=40 \
	+axi_bp_pct=60 +axi_gap_pct=40 +axi_no_interleave
BIU_TB_TOP := tb_elm_biu

define BIU_UNIT_RULES
$(BIU_UNIT_OUT)/$(1)/V$(1): $(BIU_RTL_FILES) $(BIU_TB_FILES) $(BIU_UNIT_DIR)/tests.mk
	@mkdir -p $(BIU_UNIT_OUT)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(BIU_VFLAGS) $(BIU_TB_EXTRA_$(1)) \
		--top-module $(BIU_TB_TOP) --prefix V$(1) \
		-Mdir $(BIU_UNIT_OUT)/$(1)/obj -o ../V$(1) \
		$(BIU_RTL_FILES) $(BIU_TB_FILES) \
		> $(BIU_UNIT_OUT)/$(1)/build.log 2>&1 \
		|| { tail -n 30 $(BIU_UNIT_OUT)/$(1)/build.log; exit 1; }

.PHONY: build-$(1) run-$(1)
build-$(1): $(BIU_UNIT_OUT)/$(1)/V$(1)

# Pass only when the binary exits 0 and its last line is "PASS tb_elm_biu".
run-$(1): $(BIU_UNIT_OUT)/$(1)/V$(1)
	@cd $(BIU_UNIT_OUT)/$(1) && \
	timeout $(BIU_SIM_TIMEOUT) ./V$(1) $(BIU_VFLAGS_RUN) $(BIU_RUN_ARGS_$(1)) $(BIU_ERR_ARGS) \
	  > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS $(BIU_TB_TOP)" ]; then \
	  echo "PASS $(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL $(1): exit code $$$$rc, see $(BIU_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

$(foreach t,$(BIU_UNIT_TESTS),$(eval $(call BIU_UNIT_RULES,$(t))))

.PHONY: build-biu-unit run-biu-unit
build-biu-unit: $(addprefix build-,$(BIU_UNIT_TESTS))

# Runs every test even when one fails (a failed build counts as a failed test).
run-biu-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(BIU_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(BIU_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" run-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "biu unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
