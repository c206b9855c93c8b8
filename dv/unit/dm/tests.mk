# Unit test of the Debug Module (rtl/debug/elm_dm.sv, elm_dm_cmd.sv).
# Included by the top Makefile (BUILD, VERILATOR). Standalone, from the repository root:
#   make -f dv/unit/dm/tests.mk BUILD=build VERILATOR=verilator run-tb_elm_dm
# tb_elm_dm drives random DMI sequences against elm_dm with a hart model (elm_dm_hart_model)
# and checks every read against the register-map reference model (elm_dm_ref_pkg).

DM_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DM_ROOT_DIR := $(DM_UNIT_DIR)/../../..
DM_RTL_FILES := $(DM_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(DM_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(DM_ROOT_DIR)/rtl/debug/elm_dbg_pkg.sv $(DM_ROOT_DIR)/rtl/debug/elm_dm_cmd.sv \
	$(DM_ROOT_DIR)/rtl/debug/elm_dm.sv
DM_TB_FILES := $(DM_UNIT_DIR)/elm_dm_ref_pkg.sv $(DM_UNIT_DIR)/elm_dm_hart_model.sv \
	$(DM_UNIT_DIR)/tb_elm_dm.sv
DM_UNIT_OUT := $(BUILD)/unit/dm
DM_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 2 --x-assign unique --x-initial unique

.PHONY: run-tb_elm_dm

$(DM_UNIT_OUT)/Vtb_elm_dm: $(DM_RTL_FILES) $(DM_TB_FILES) $(DM_UNIT_DIR)/tests.mk
	@mkdir -p $(DM_UNIT_OUT)
	@$(VERILATOR) $(DM_VFLAGS) --top-module tb_elm_dm -Mdir $(DM_UNIT_OUT) -o Vtb_elm_dm \
	  $(DM_RTL_FILES) $(DM_TB_FILES) > $(DM_UNIT_OUT)/build.log 2>&1 || \
	  (tail -30 $(DM_UNIT_OUT)/build.log; exit 1)

run-tb_elm_dm: $(DM_UNIT_OUT)/Vtb_elm_dm
	@$(DM_UNIT_OUT)/Vtb_elm_dm +verilator+rand+reset+2 +verilator+seed+1 \
	  > $(DM_UNIT_OUT)/run.log 2>&1; rc=$$?; grep -E '^(PASS|FAIL) ' $(DM_UNIT_OUT)/run.log | tail -1 \
	  || echo "FAIL tb_elm_dm: no result line (see $(DM_UNIT_OUT)/run.log)"; \
	  test $$rc -eq 0 && grep -q '^PASS ' $(DM_UNIT_OUT)/run.log
