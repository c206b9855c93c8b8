# Synthesis and layout targets of the Elmwood core (ASAP7, OpenROAD flow in FLOW_HOME).
# Include from the repository Makefile, or run alone: make -f syn/syn.mk <target> [VAR=...].
#
# make synth TOP=<top> CFG=<mgmt|app>
#     Flow synthesis of one top (a unit such as elm_decode, or elm_core_mgmt / elm_core_app),
#     then static timing at the slow corner (WC). Reports in build/syn/<top>/<cfg>/:
#     synth_stat.txt (cells, area); for the netlist as synthesized (sta_wc_*) and after
#     OpenROAD repair_design (sta_wc_rep_*): *_summary.rpt (WNS, TNS, failing end points,
#     WNS per path group), *_paths.rpt and *_reg2reg.rpt (worst paths), *_drv.rpt (slew,
#     capacitance and fanout violations), *_levels.rpt (cells, area, slacks and the five
#     worst paths with start, end and logic levels).
# make synth-units CFG=<mgmt|app>
#     synth for every unit top in SYN_UNITS, SYN_JOBS at a time; table in
#     build/syn/units_<cfg>.rpt.
# make pnr
#     Full flow (floorplan to final report) of the Management configuration. The core is laid
#     out whole when its units add up to at most PNR_MAX_CELLS cells, otherwise unit by unit
#     (every unit in SYN_UNITS), from the same config and SDC.
# make pnr-unit-<unit>
#     Full flow of one unit of the Management configuration.

SYN_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_ROOT    := $(abspath $(SYN_DIR)/..)
SYN_BUILD   ?= $(SYN_ROOT)/build/syn
NUM_CORES   ?= 4
TOP         ?= elm_core_mgmt
# A core top carries its configuration in its name.
CFG         ?= $(if $(filter elm_core_app,$(TOP)),app,mgmt)
SYN_UNITS   ?= elm_decode elm_rename elm_rob elm_commit elm_frontend elm_icache elm_biu \
               elm_lsu elm_issue elm_fp_issue elm_exu elm_fp_exu elm_fpu elm_dcache elm_mmu \
               elm_safety
PNR_MAX_CELLS ?= 40000
# Units synthesized at once by synth-units (each takes one core)
SYN_JOBS    ?= 1
STA         ?= sta
OPENROAD    ?= openroad
PYTHON      ?= python3

# Yosys' abc needs a short TMPDIR and a real terminal type.
SYN_ENV = TMPDIR=/tmp TERM=xterm

# ORFS make for one top and configuration: $(call syn_orfs,<top>,<cfg>) <targets>
# (checked when used, so that including this file needs no flow installation)
syn_orfs = test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }; \
  $(SYN_ENV) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk TOP=$(1) CFG=$(2) \
  WORK_HOME=$(SYN_BUILD)/$(1)/$(2) NUM_CORES=$(NUM_CORES)

# Result and report folders the flow uses for <top>,<cfg>
syn_results = $(SYN_BUILD)/$(1)/$(2)/results/asap7/$(1)/$(2)
syn_reports = $(SYN_BUILD)/$(1)/$(2)/reports/asap7/$(1)/$(2)

# Synthesis and STA of one top: $(call syn_one,<top>,<cfg>)
define syn_one
	@echo "== synth $(1) ($(2))"
	@mkdir -p $(SYN_BUILD)/$(1)/$(2)
	$(call syn_orfs,$(1),$(2)) synth
	cp $(call syn_reports,$(1),$(2))/synth_stat.txt $(SYN_BUILD)/$(1)/$(2)/synth_stat.txt
	@echo "== sta $(1) ($(2)), slow corner: as synthesized, then after repair_design"
	libs="$$($(call syn_orfs,$(1),$(2)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	out=$(SYN_BUILD)/$(1)/$(2); \
	ELM_STA_LIBS="$$libs" ELM_STA_NETLIST=$(call syn_results,$(1),$(2))/1_2_yosys.v \
	  ELM_STA_TOP=$(1) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out ELM_STA_TAG=sta_wc \
	  $(STA) -no_init -no_splash -exit $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc.log 2>&1 || \
	  { tail -20 $$out/sta_wc.log; exit 1; }; \
	ELM_STA_LIBS="$$libs" ELM_STA_ODB=$(call syn_results,$(1),$(2))/1_synth.odb \
	  ELM_STA_TOP=$(1) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out \
	  ELM_STA_TAG=sta_wc_rep $(OPENROAD) -threads 1 -no_init -no_splash -exit \
	  $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc_rep.log 2>&1 || \
	  { tail -20 $$out/sta_wc_rep.log; exit 1; }
	$(PYTHON) $(SYN_DIR)/sta_levels.py $(SYN_BUILD)/$(1)/$(2)
	@cat $(SYN_BUILD)/$(1)/$(2)/sta_wc_rep_levels.rpt

endef

.PHONY: synth synth-units pnr pnr-core pnr-units

synth:
	$(call syn_one,$(TOP),$(CFG))

# Units run as separate targets so that SYN_JOBS of them synthesize at once (one core each).
SYN_UNIT_TARGETS := $(addprefix synth-unit-,$(SYN_UNITS))

synth-units:
	@mkdir -p $(SYN_BUILD)
	@$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk -k -j$(SYN_JOBS) CFG=$(CFG) \
	  $(SYN_UNIT_TARGETS); rc=$$?; \
	$(PYTHON) $(SYN_DIR)/sta_levels.py --table $(SYN_BUILD) $(CFG) $(SYN_UNITS) \
	  > $(SYN_BUILD)/units_$(CFG).rpt; cat $(SYN_BUILD)/units_$(CFG).rpt; exit $$rc

synth-unit-%:
	@echo "== synth $* ($(CFG)), log in $(SYN_BUILD)/$*.$(CFG).synth.log"
	@$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth TOP=$* CFG=$(CFG) \
	  > $(SYN_BUILD)/$*.$(CFG).synth.log 2>&1 || { echo "FAIL synth $* $(CFG)"; exit 1; }
	@echo "PASS synth $* ($(CFG))"

# Layout of the Management configuration: whole core or unit by unit, by cell count. The
# count is the sum of the unit netlists (synth-units), so the whole core is synthesized only
# when it is small enough to be laid out in one piece.
pnr:
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth-units CFG=mgmt
	@cells=0; for u in $(SYN_UNITS); do \
	  c=$$($(PYTHON) $(SYN_DIR)/sta_levels.py --cells $(SYN_BUILD)/$$u/mgmt) || exit 1; \
	  cells=$$((cells + c)); \
	done; \
	echo "Management units: $$cells cells (limit for one layout: $(PNR_MAX_CELLS))"; \
	if [ $$cells -le $(PNR_MAX_CELLS) ]; then \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-core; \
	else \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-units; \
	fi

pnr-core:
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth TOP=elm_core_mgmt CFG=mgmt
	$(call syn_orfs,elm_core_mgmt,mgmt) finish

# One unit after the other (a layout takes NUM_CORES cores).
pnr-units:
	@fail=0; for u in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-unit-$$u || fail=1; \
	done; exit $$fail

# Full flow of one unit of the Management configuration; final reports in
# build/syn/<unit>/mgmt/reports/asap7/<unit>/mgmt/ (6_finish.rpt, 6_report.json).
pnr-unit-%:
	@mkdir -p $(SYN_BUILD)
	@echo "== pnr $* (mgmt), log in $(SYN_BUILD)/$*.mgmt.pnr.log"
	@$(call syn_orfs,$*,mgmt) finish > $(SYN_BUILD)/$*.mgmt.pnr.log 2>&1 || \
	  { echo "FAIL pnr $*"; tail -20 $(SYN_BUILD)/$*.mgmt.pnr.log; exit 1; }
	@echo "PASS pnr $* (mgmt)"
