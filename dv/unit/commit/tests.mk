# Unit test of the commit unit's architectural next pc (rtl/commit/elm_commit_npc.sv).
# Included by the top Makefile (BUILD, VERILATOR). Standalone, from the repository root:
#   make -f dv/unit/commit/tests.mk BUILD=build VERILATOR=verilator run-tb_elm_commit_npc
# tb_elm_commit_npc runs a random program trace through a ROB model (out-of-order branch
# resolution, mispredicts, flushes, debug episodes) and checks the next pc against the trace
# whenever the ROB model is empty, for both configurations.

NPC_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
NPC_ROOT_DIR := $(NPC_UNIT_DIR)/../../..
NPC_RTL_FILES := $(NPC_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(NPC_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(NPC_ROOT_DIR)/rtl/commit/elm_commit_npc.sv
NPC_TB_FILES := $(NPC_UNIT_DIR)/tb_elm_commit_npc.sv
NPC_UNIT_OUT := $(BUILD)/unit/commit
NPC_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 2 --x-assign unique --x-initial unique

.PHONY: run-tb_elm_commit_npc

$(NPC_UNIT_OUT)/%/Vtb_elm_commit_npc: $(NPC_RTL_FILES) $(NPC_TB_FILES) $(NPC_UNIT_DIR)/tests.mk
	@mkdir -p $(NPC_UNIT_OUT)/$*
	@$(VERILATOR) $(NPC_VFLAGS) --top-module tb_elm_commit_npc -GCfgSel=$(if $(filter mgmt,$*),1,0) \
	  -Mdir $(NPC_UNIT_OUT)/$* -o Vtb_elm_commit_npc $(NPC_RTL_FILES) $(NPC_TB_FILES) \
	  > $(NPC_UNIT_OUT)/$*/build.log 2>&1 || (tail -30 $(NPC_UNIT_OUT)/$*/build.log; exit 1)

run-tb_elm_commit_npc: $(NPC_UNIT_OUT)/app/Vtb_elm_commit_npc $(NPC_UNIT_OUT)/mgmt/Vtb_elm_commit_npc
	@fail=0; for c in app mgmt; do \
	  $(NPC_UNIT_OUT)/$$c/Vtb_elm_commit_npc +verilator+rand+reset+2 +verilator+seed+1 \
	    > $(NPC_UNIT_OUT)/$$c/run.log 2>&1 || fail=1; \
	  grep -E '^(PASS|FAIL) ' $(NPC_UNIT_OUT)/$$c/run.log | tail -1 | sed "s/$$/ ($$c)/" || fail=1; \
	  grep -q '^PASS ' $(NPC_UNIT_OUT)/$$c/run.log || fail=1; \
	done; exit $$fail
