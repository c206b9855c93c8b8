# Synthesis and layout targets of the Elmwood core (ASAP7, OpenROAD flow in FLOW_HOME).
# Include from the repository Makefile, or run alone: make -f syn/syn.mk <target> [VAR=...].
#
# make synth TOP=<top> CFG=<mgmt|app>
#     Flow synthesis of one top (a unit such as elm_decode, or elm_core_mgmt / elm_core_app),
#     then static timing: setup and recovery at the slow corner (WC), hold and removal at WC
#     and at the fast corner (BC). Reports in build/syn/<top>/<cfg>/: synth_stat.txt (cells,
#     area); for the netlist as synthesized (sta_wc_*) and after OpenROAD repair_design
#     (sta_wc_rep_*): *_summary.rpt (WNS, TNS, failing end points, WNS per path group, per
#     corner recovery, removal, hold, input-port and output-port hold), *_paths.rpt,
#     *_reg2reg.rpt and *_hold_paths.rpt (worst paths), *_drv.rpt (slew, capacitance and
#     fanout violations), *_levels.rpt (cells, area, slacks and the five worst paths with
#     start, end and logic levels).
# make synth-units CFG=<mgmt|app>
#     synth for every unit top in SYN_UNITS, SYN_JOBS at a time; table in
#     build/syn/units_<cfg>.rpt.
# make synth-core-units CFG=<mgmt|app>
#     synth-units, then stitch-core: timing of the whole core from its unit netlists.
# make stitch-core CFG=<mgmt|app> [STITCH_UNITS_DIR=<folder>]
#     Stitched timing of elm_core_<cfg>, setup and hold at the slow (WC) and the fast (BC)
#     corner (hold with ideal clocks, before clock-tree synthesis), from the unit netlists of
#     synth-units in STITCH_UNITS_DIR (default the SYN_BUILD folder; every unit of SYN_UNITS
#     must be there, else the target fails). The core top is synthesized by the flow with every
#     unit instance a black box (syn/stitch_glue.tcl), so that only the interconnect is mapped;
#     the black box ports are checked against the unit netlists (syn/stitch_ports.py); OpenSTA
#     links the glue and the unit netlists and times them with the core SDC
#     (syn/sta_stitch.tcl): as synthesized (OpenSTA, reports stitch_*) and, unless
#     STITCH_REPAIR=0, after OpenROAD repair_design (stitch_rep_*). Reports in
#     build/syn/stitch/<cfg>/: *_summary.rpt (WNS, TNS, failing end points, per corner and
#     check), stitch.rpt and stitch_rep.rpt (the corner figures, worst hold paths per corner;
#     at WC the worst paths, worst path per pair of start and end unit with the boundary nets
#     it crosses, worst path inside each unit), *_paths.rpt, *_hold_paths.rpt and
#     *_pairs.rpt (full paths), *_drv.rpt (electrical violations), stitch_ports.rpt.
#     STITCH_STUB_UNITS=<units>: those units are register stubs, for a partial timing of the
#     others (named in every report); a missing netlist of any other unit still fails.
# make synth-lockstep CFG=<mgmt|app>
#     Timing of the split-lock top elm_lockstep_<cfg> with both cores as register stubs: the
#     flow synthesizes the top with the elm_core module a black box (syn/ls_glue.tcl), so that
#     only the delay lines, compare trees, record, reference-domain part and mode logic are
#     mapped; syn/stitch_ports.py --stub writes the core's stub (a flip-flop on every port
#     bit); OpenSTA (as synthesized, lockstep_*) and OpenROAD (after repair_design,
#     lockstep_rep_*) time the two with syn/elm_lockstep.sdc (syn/sta_lockstep.tcl). Every path
#     from a core output through the compare to the record and the fatal output starts at a
#     stub flip-flop. Reports in build/syn/lockstep/<cfg>/: *_summary.rpt (WNS, TNS, failing
#     end points, WNS from the cores, to the record port, to the fault outputs, per clock),
#     *_paths.rpt (worst paths), *_drv.rpt, glue_stat.txt (cells of the top without cores).
# make pnr
#     Layout of the Management configuration: whole when its units add up to at most
#     PNR_MAX_CELLS cells, otherwise block by block (pnr-blocks, pnr-layouts, pnr-report):
#     a unit of at most PNR_MAX_CELLS cells is a block, a larger one is laid out as its
#     sub-modules (one block per module) and its glue, each from the same config and SDC.
# make pnr-blocks
#     The block table (syn/pnr_blocks.py) in build/syn/pnr_blocks.txt, every block
#     synthesized (synth-block-<block>) and timed as synth does; compared with the committed
#     syn/pnr_blocks.txt.
# make pnr-block-<block>
#     Full flow of one block of the table, with its utilization and run-time settings.
# make pnr-unit-<unit>
#     Full flow of one unit of the Management configuration with the settings of config.mk.
# make pnr-report [PNR_BLOCKS=<blocks>]
#     The reader (syn/pnr_report.py): per block its netlist hash and, from its finished layout,
#     routed, router DRC count, setup and hold worst slack at the slow and the fast corner (the
#     final database re-timed per corner), utilization, power; recorded in PNR_RESULTS
#     (syn/pnr_results.txt); fails for a block without a clean result of its netlist.

SYN_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_ROOT    := $(abspath $(SYN_DIR)/..)
# (under BUILD when the repository Makefile passes one)
SYN_BUILD   ?= $(if $(BUILD),$(abspath $(BUILD))/syn,$(SYN_ROOT)/build/syn)
NUM_CORES   ?= 4
TOP         ?= elm_core_mgmt
# A core top carries its configuration in its name.
CFG         ?= $(if $(filter elm_core_app,$(TOP)),app,mgmt)
SYN_UNITS   ?= elm_decode elm_rename elm_rob elm_commit elm_frontend elm_icache elm_biu \
               elm_lsu elm_issue elm_fp_issue elm_exu elm_fp_exu elm_fpu elm_dcache elm_mmu \
               elm_safety
PNR_MAX_CELLS ?= 40000
# Unit netlists of stitch-core (a SYN_BUILD folder of synth-units) and its work folder
STITCH_UNITS_DIR ?= $(SYN_BUILD)
STITCH_BUILD ?= $(SYN_BUILD)/stitch/$(CFG)
# Worst paths to end points of its own unit inspected per start unit (crossing search)
STITCH_SCAN ?= 2000
# 1: also time the stitched core after OpenROAD repair_design (reports stitch_rep_*)
STITCH_REPAIR ?= 1
# Units asked for by name to be register stubs (a flip-flop per port bit, syn/stitch_ports.py)
# instead of their netlists: a partial timing, named as such in every report; empty for the
# whole core
STITCH_STUB_UNITS ?=
# Units synthesized at once by synth-units (each takes one core)
SYN_JOBS    ?= 1
STA         ?= sta
OPENROAD    ?= openroad
PYTHON      ?= python3

# Yosys' abc needs a short TMPDIR and a real terminal type.
SYN_ENV = TMPDIR=/tmp TERM=xterm

# ORFS make for one top and configuration: $(call syn_orfs,<top>,<cfg>) <targets>
# (checked when used, so that including this file needs no flow installation). The flow's
# make runs serially (-j1): its rule for 1_2_yosys.v and 1_2_yosys.sdc names two targets
# with one recipe, which a parallel make (synth-units with SYN_JOBS > 1 passes its job
# server down) runs once per target, that is Yosys twice per unit.
syn_orfs = test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }; \
  $(SYN_ENV) $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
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
	@echo "== sta $(1) ($(2)), slow and fast corner: as synthesized, then after repair_design"
	libs="$$($(call syn_orfs,$(1),$(2)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	bc_libs="$$($(call syn_orfs,$(1),$(2)) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')"; \
	[ -n "$$libs" ] && [ -n "$$bc_libs" ] || { echo "FAIL no Liberty files of WC or BC"; exit 1; }; \
	out=$(SYN_BUILD)/$(1)/$(2); \
	ELM_STA_LIBS="$$libs" ELM_STA_BC_LIBS="$$bc_libs" \
	  ELM_STA_NETLIST=$(call syn_results,$(1),$(2))/1_2_yosys.v \
	  ELM_STA_TOP=$(1) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out ELM_STA_TAG=sta_wc \
	  $(STA) -no_init -no_splash -exit $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc.log 2>&1 || \
	  { tail -20 $$out/sta_wc.log; exit 1; }; \
	ELM_STA_LIBS="$$libs" ELM_STA_BC_LIBS="$$bc_libs" \
	  ELM_STA_ODB=$(call syn_results,$(1),$(2))/1_synth.odb \
	  ELM_STA_TOP=$(1) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out \
	  ELM_STA_TAG=sta_wc_rep $(OPENROAD) -threads 1 -no_init -no_splash -exit \
	  $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc_rep.log 2>&1 || \
	  { tail -20 $$out/sta_wc_rep.log; exit 1; }
	$(PYTHON) $(SYN_DIR)/sta_levels.py $(SYN_BUILD)/$(1)/$(2)
	@cat $(SYN_BUILD)/$(1)/$(2)/sta_wc_rep_levels.rpt

endef

.PHONY: synth synth-units synth-core-units stitch-core synth-lockstep pnr pnr-core pnr-blocks \
  synth-block-run pnr-layouts pnr-report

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

# Timing of the whole core from its unit netlists (see the header).
synth-core-units:
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth-units CFG=$(CFG)
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk stitch-core CFG=$(CFG) \
	  STITCH_UNITS_DIR=$(SYN_BUILD)

STITCH_TOP   = elm_core_$(CFG)
STITCH_GLUE  = $(STITCH_BUILD)/glue/results/asap7/$(STITCH_TOP)/$(CFG)
STITCH_REAL_UNITS = $(filter-out $(STITCH_STUB_UNITS),$(SYN_UNITS))
# Netlist of a unit for stitch-core: its synth-units netlist, or its stub when asked for
stitch_netlist = $(strip $(if $(filter $(1),$(STITCH_STUB_UNITS)),$(STITCH_BUILD)/stubs/$(1).v,\
  $(STITCH_UNITS_DIR)/$(1)/$(CFG)/results/asap7/$(1)/$(CFG)/1_2_yosys.v))

# A flow variable of the core top: $(call stitch_print,<variable>) (shell command substitution)
stitch_print = $(call syn_orfs,$(STITCH_TOP),$(CFG)) print-$(1) | sed -n 's/^$(1): //p'
# Stitched timing: $(call stitch_sta,<report tag>,<tool>,<LEF files: empty for OpenSTA>)
define stitch_sta
libs="$$($(call stitch_print,WC_LIB_FILES))"; \
[ -n "$$libs" ] || { echo "FAIL no slow-corner Liberty files"; exit 1; }; \
bc_libs="$$($(call stitch_print,BC_LIB_FILES))"; \
[ -n "$$bc_libs" ] || { echo "FAIL no fast-corner Liberty files"; exit 1; }; \
ELM_STA_LIBS="$$libs" ELM_STA_BC_LIBS="$$bc_libs" ELM_STITCH_LEFS="$(3)" \
  ELM_STITCH_GLUE=$(STITCH_GLUE)/1_2_yosys.v \
  ELM_STITCH_STUBS="$(strip $(STITCH_STUB_UNITS))" \
  ELM_STITCH_NETLISTS="$(foreach u,$(SYN_UNITS),$(u)=$(call stitch_netlist,$(u)))" \
  ELM_STA_TOP=$(STITCH_TOP) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$(STITCH_BUILD) \
  ELM_STA_TAG=$(1) ELM_STITCH_SCAN=$(STITCH_SCAN) \
  $(2) -no_init -no_splash -exit $(SYN_DIR)/sta_stitch.tcl > $(STITCH_BUILD)/$(1).log 2>&1 || \
  { tail -20 $(STITCH_BUILD)/$(1).log; exit 1; }; \
for c in "WC setup" "WC hold" "BC setup" "BC hold" "WC recovery" "WC removal" "BC recovery" \
    "BC removal"; do \
  grep -q "^stitch: $$c WNS" $(STITCH_BUILD)/$(1).log || \
    { echo "FAIL $(1): $$c timing did not finish"; tail -20 $(STITCH_BUILD)/$(1).log; exit 1; }; \
done; grep '^stitch: ' $(STITCH_BUILD)/$(1).log
endef

stitch-core:
	@echo "== stitched timing of $(STITCH_TOP), unit netlists of $(STITCH_UNITS_DIR)"
	@for u in $(STITCH_STUB_UNITS); do \
	  case " $(SYN_UNITS) " in *" $$u "*) echo "unit $$u: register stub (asked for)";; \
	  *) echo "FAIL $$u in STITCH_STUB_UNITS is not a unit of SYN_UNITS"; exit 1;; esac; \
	done
	@missing=0; for u in $(STITCH_REAL_UNITS); do \
	  f=$(call stitch_netlist,$$u); \
	  if [ -s "$$f" ]; then echo "unit $$u: $$f"; \
	  else echo "FAIL unit netlist of $$u missing: $$f"; missing=1; fi; \
	done; [ $$missing -eq 0 ]
	@rm -rf $(STITCH_BUILD)/glue $(STITCH_BUILD)/stubs
	@mkdir -p $(STITCH_BUILD)
	@echo "== glue synthesis of $(STITCH_TOP), units as black boxes, log in $(STITCH_BUILD)/glue.log"
	@export ELM_STITCH_UNITS="$(SYN_UNITS)"; \
	  $(call syn_orfs,$(STITCH_TOP),$(CFG)) WORK_HOME=$(STITCH_BUILD)/glue \
	  SYNTH_CANONICALIZE_TCL=$(SYN_DIR)/stitch_glue.tcl $(STITCH_GLUE)/1_2_yosys.v \
	  > $(STITCH_BUILD)/glue.log 2>&1 || { tail -20 $(STITCH_BUILD)/glue.log; exit 1; }
	cp $(STITCH_BUILD)/glue/reports/asap7/$(STITCH_TOP)/$(CFG)/synth_stat.txt \
	  $(STITCH_BUILD)/glue_stat.txt
ifneq ($(strip $(STITCH_STUB_UNITS)),)
	@$(PYTHON) $(SYN_DIR)/stitch_ports.py --stub $(STITCH_GLUE)/stitch_unit_ports.v \
	  $(STITCH_BUILD)/stubs $(STITCH_STUB_UNITS)
endif
	@echo "== port check of the black boxes against the unit netlists"
	@$(PYTHON) $(SYN_DIR)/stitch_ports.py $(STITCH_GLUE)/stitch_unit_ports.v \
	  $(foreach u,$(SYN_UNITS),$(u)=$(call stitch_netlist,$(u))) \
	  > $(STITCH_BUILD)/stitch_ports.rpt; rc=$$?; cat $(STITCH_BUILD)/stitch_ports.rpt; \
	  exit $$rc
	@echo "== sta of the stitched core (WC and BC), as synthesized, log in $(STITCH_BUILD)/stitch.log"
	@$(call stitch_sta,stitch,$(STA),)
	@cat $(STITCH_BUILD)/stitch_summary.rpt
ifneq ($(STITCH_REPAIR),0)
	@echo "== sta of the stitched core after repair_design, log in $(STITCH_BUILD)/stitch_rep.log"
	@$(call stitch_sta,stitch_rep,$(OPENROAD) -threads 1,$$($(call stitch_print,TECH_LEF)) \
	  $$($(call stitch_print,SC_LEF)) $$($(call stitch_print,ADDITIONAL_LEFS)))
	@cat $(STITCH_BUILD)/stitch_rep_summary.rpt
endif

# ---- Split-lock top with register stubs for its cores (see the header: synth-lockstep) ----
LS_TOP   = elm_lockstep_$(CFG)
LS_BUILD = $(SYN_BUILD)/lockstep/$(CFG)
LS_GLUE  = $(LS_BUILD)/glue/results/asap7/$(LS_TOP)/$(CFG)
# A flow variable of the lockstep top (shell command substitution)
ls_print = $(call syn_orfs,$(LS_TOP),$(CFG)) print-$(1) | sed -n 's/^$(1): //p'
# Timing of the stubbed top: $(call ls_sta,<report tag>,<tool>,<LEF files: empty for OpenSTA>)
define ls_sta
libs="$$($(call ls_print,WC_LIB_FILES))"; \
[ -n "$$libs" ] || { echo "FAIL no slow-corner Liberty files"; exit 1; }; \
ELM_STA_LIBS="$$libs" ELM_LS_LEFS="$(3)" \
  ELM_LS_NETLISTS="$(LS_BUILD)/stubs/elm_core.v $(LS_GLUE)/1_2_yosys.v" \
  ELM_STA_TOP=$(LS_TOP) ELM_STA_SDC=$(SYN_DIR)/elm_lockstep.sdc ELM_STA_OUT=$(LS_BUILD) \
  ELM_STA_TAG=$(1) $(2) -no_init -no_splash -exit $(SYN_DIR)/sta_lockstep.tcl \
  > $(LS_BUILD)/$(1).log 2>&1 || { tail -20 $(LS_BUILD)/$(1).log; exit 1; }; \
grep -q '^sta_lockstep: WNS' $(LS_BUILD)/$(1).log || \
  { echo "FAIL $(1): timing did not finish"; tail -20 $(LS_BUILD)/$(1).log; exit 1; }
endef

synth-lockstep:
	@rm -rf $(LS_BUILD)/glue $(LS_BUILD)/stubs
	@mkdir -p $(LS_BUILD)
	@echo "== synthesis of $(LS_TOP), cores as black boxes, log in $(LS_BUILD)/glue.log"
	@$(call syn_orfs,$(LS_TOP),$(CFG)) WORK_HOME=$(LS_BUILD)/glue \
	  SYNTH_CANONICALIZE_TCL=$(SYN_DIR)/ls_glue.tcl $(LS_GLUE)/1_2_yosys.v \
	  > $(LS_BUILD)/glue.log 2>&1 || { tail -20 $(LS_BUILD)/glue.log; exit 1; }
	cp $(LS_BUILD)/glue/reports/asap7/$(LS_TOP)/$(CFG)/synth_stat.txt $(LS_BUILD)/glue_stat.txt
	@$(PYTHON) $(SYN_DIR)/stitch_ports.py --stub $(LS_GLUE)/stitch_unit_ports.v \
	  $(LS_BUILD)/stubs elm_core
	@echo "== sta of $(LS_TOP) with core stubs (slow corner), as synthesized"
	@$(call ls_sta,lockstep,$(STA),)
	@cat $(LS_BUILD)/lockstep_summary.rpt
	@echo "== sta of $(LS_TOP) with core stubs after repair_design"
	@$(call ls_sta,lockstep_rep,$(OPENROAD) -threads 1,$$($(call ls_print,TECH_LEF)) \
	  $$($(call ls_print,SC_LEF)) $$($(call ls_print,ADDITIONAL_LEFS)))
	@cat $(LS_BUILD)/lockstep_rep_summary.rpt
# ---- (end of the split-lock block) ----

# ---- Layout of the Management configuration, whole or block by block ----
# The core is laid out whole when its units add up to at most PNR_MAX_CELLS cells (the sum of
# the synth-units netlists), otherwise block by block: the blocks of syn/pnr_blocks.py (a unit
# of at most PNR_MAX_CELLS cells; a larger unit as its sub-modules, one block per module, and
# its glue), each synthesized by the flow from the same config and SDC and laid out unless the
# results table records a clean layout of its current netlist; then the reader checks every
# block (syn/pnr_report.py).
PNR_PLAN       ?= $(SYN_BUILD)/pnr_plan.txt
PNR_TABLE      ?= $(SYN_BUILD)/pnr_blocks.txt
export PNR_PLAN
PNR_RESULTS    ?= $(SYN_DIR)/pnr_results.txt
# Commit of the layouts recorded by pnr-report
PNR_COMMIT     ?= $(shell git -C $(SYN_ROOT) rev-parse --short HEAD 2>/dev/null)
# Command put before every layout run (for a lock or a job slot; empty: none)
PNR_WRAP       ?=
# Blocks of the table laid out or read (default: all); post-synthesis slack for ELM_PNR_FAST
PNR_BLOCKS     ?=
PNR_FAST_SLACK ?= 600
export PNR_FAST_SLACK

# Field of a block's line in the block table: $(call pnr_field,<block>,<column>) (shell)
pnr_field = awk '$$1 == "$(1)" { print $$$(2) }' $(PNR_TABLE)
# Unit of a block of the plan (shell)
pnr_unit = awk '$$1 == "$(1)" { print $$2 }' $(PNR_PLAN)
# The flow for block <block> below unit <unit>: $(call blk_orfs,<block>,<unit>)
blk_orfs = $(call syn_orfs,$(2),mgmt) WORK_HOME=$(SYN_BUILD)/$(1)/mgmt ELM_BLOCK=$(1) \
  ELM_BLOCK_PLAN=$(PNR_PLAN)
blk_results = $(SYN_BUILD)/$(1)/mgmt/results/asap7/$(1)/mgmt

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
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-blocks && \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-layouts; \
	  rc=$$?; $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-report || exit 1; \
	  exit $$rc; \
	fi

pnr-core:
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth TOP=elm_core_mgmt CFG=mgmt
	$(call syn_orfs,elm_core_mgmt,mgmt) finish

# The block table from the unit netlists of synth-units: plan the blocks, synthesize those
# without a netlist (SYN_JOBS at a time), plan again (a sub-module over the limit is split),
# until every block has a netlist; then the table, compared with the committed one.
pnr-blocks:
	@for round in 1 2 3 4; do \
	  todo=$$($(PYTHON) $(SYN_DIR)/pnr_blocks.py plan $(SYN_BUILD) $(PNR_MAX_CELLS) \
	    $(SYN_UNITS)) || exit 1; \
	  [ -z "$$todo" ] && break; \
	  echo "== blocks to synthesize: $$todo"; \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk -k -j$(SYN_JOBS) \
	    $$(for b in $$todo; do echo synth-block-$$b; done) || exit 1; \
	done
	@$(PYTHON) $(SYN_DIR)/pnr_blocks.py table $(SYN_BUILD) $(PNR_MAX_CELLS) $(SYN_UNITS) \
	  > $(PNR_TABLE); rc=$$?; cat $(PNR_TABLE); \
	if cmp -s $(PNR_TABLE) $(SYN_DIR)/pnr_blocks.txt; then \
	  echo "block table: as committed (syn/pnr_blocks.txt)"; \
	else echo "block table: differs from syn/pnr_blocks.txt (netlists changed)"; fi; exit $$rc

# Synthesis and post-synthesis timing of one block below a unit (a line of the plan): the flow
# elaborates the unit and keeps the block's module (ELM_BLOCK_STEP=extract), then synthesizes
# it; timing as for synth.
synth-block-%:
	@unit=$$($(call pnr_unit,$*)); [ -n "$$unit" ] || { echo "FAIL no plan line for $*"; exit 1; }; \
	mkdir -p $(SYN_BUILD)/$*/mgmt; log=$(SYN_BUILD)/$*.mgmt.synth.log; \
	echo "== synth block $* of $$unit, log in $$log"; \
	$(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk synth-block-run BLOCK=$* UNIT=$$unit \
	  > $$log 2>&1 || { echo "FAIL synth block $*"; tail -20 $$log; exit 1; }; \
	echo "PASS synth block $*"

synth-block-run:
	rm -f $(call blk_results,$(BLOCK))/1_*
	$(call blk_orfs,$(BLOCK),$(UNIT)) ELM_BLOCK_STEP=extract \
	  $(call blk_results,$(BLOCK))/1_1_yosys_canonicalize.rtlil
	$(call blk_orfs,$(BLOCK),$(UNIT)) synth
	cp $(SYN_BUILD)/$(BLOCK)/mgmt/reports/asap7/$(BLOCK)/mgmt/synth_stat.txt \
	  $(SYN_BUILD)/$(BLOCK)/mgmt/synth_stat.txt
	libs="$$($(call blk_orfs,$(BLOCK),$(UNIT)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	bc_libs="$$($(call blk_orfs,$(BLOCK),$(UNIT)) print-BC_LIB_FILES | \
	  sed -n 's/^BC_LIB_FILES: //p')"; \
	[ -n "$$libs" ] && [ -n "$$bc_libs" ] || { echo "FAIL no Liberty files of WC or BC"; exit 1; }; \
	out=$(SYN_BUILD)/$(BLOCK)/mgmt; \
	ELM_STA_LIBS="$$libs" ELM_STA_BC_LIBS="$$bc_libs" \
	  ELM_STA_NETLIST=$(call blk_results,$(BLOCK))/1_2_yosys.v \
	  ELM_STA_TOP=$(BLOCK) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out ELM_STA_TAG=sta_wc \
	  $(STA) -no_init -no_splash -exit $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc.log 2>&1 || \
	  { tail -20 $$out/sta_wc.log; exit 1; }; \
	ELM_STA_LIBS="$$libs" ELM_STA_BC_LIBS="$$bc_libs" \
	  ELM_STA_ODB=$(call blk_results,$(BLOCK))/1_synth.odb \
	  ELM_STA_TOP=$(BLOCK) ELM_STA_SDC=$(SYN_DIR)/elm_core.sdc ELM_STA_OUT=$$out \
	  ELM_STA_TAG=sta_wc_rep $(OPENROAD) -threads 1 -no_init -no_splash -exit \
	  $(SYN_DIR)/sta_synth.tcl > $$out/sta_wc_rep.log 2>&1 || \
	  { tail -20 $$out/sta_wc_rep.log; exit 1; }
	cat $(SYN_BUILD)/$(BLOCK)/mgmt/sta_wc_rep_summary.rpt

# Layout of every block of the table (or of PNR_BLOCKS) without a clean result of its current
# netlist in the results table, smallest first, one after the other.
pnr-layouts:
	@test -s $(PNR_TABLE) || { echo "FAIL no block table $(PNR_TABLE) (make pnr-blocks)"; exit 1; }
	@fail=0; for b in $$(awk '$$4 ~ /^[0-9,]+$$/ { c = $$4; gsub(",", "", c); print c, $$1 }' \
	    $(PNR_TABLE) | sort -n | awk '{ print $$2 }'); do \
	  case " $(or $(PNR_BLOCKS),$$b) " in *" $$b "*) ;; *) continue;; esac; \
	  if $(PYTHON) $(SYN_DIR)/pnr_report.py --clean $(PNR_RESULTS) $(SYN_BUILD) $$b; then \
	    echo "== $$b: clean layout of this netlist recorded, not laid out again"; continue; \
	  fi; \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/syn.mk pnr-block-$$b || fail=1; \
	done; exit $$fail

# Layout of one block of the table (a unit block in the unit's synth-units folder); a block
# below a unit is elaborated again first if its sources changed (the extract step), so that
# the flow never runs the unit's elaboration under the block's name.
pnr-block-%:
	@test -s $(PNR_TABLE) || { echo "FAIL no block table $(PNR_TABLE) (make pnr-blocks)"; exit 1; }
	@unit=$$($(call pnr_field,$*,2)); util=$$($(call pnr_field,$*,7)); \
	fast=$$($(call pnr_field,$*,8)); [ -n "$$unit" ] || { echo "FAIL $* is not a block"; exit 1; }; \
	log=$(SYN_BUILD)/$*.mgmt.pnr.log; \
	echo "== pnr block $* (unit $$unit, utilization $$util %, fast $$fast), log in $$log"; \
	if [ "$$unit" = "$*" ]; then \
	  $(PNR_WRAP) $(call syn_orfs,$*,mgmt) CORE_UTILIZATION=$$util ELM_PNR_FAST=$$fast finish \
	    > $$log 2>&1; \
	else \
	  $(PNR_WRAP) sh -c '$(call blk_orfs,$*,'"$$unit"') ELM_BLOCK_STEP=extract \
	    $(call blk_results,$*)/1_1_yosys_canonicalize.rtlil && \
	    $(call blk_orfs,$*,'"$$unit"') CORE_UTILIZATION='"$$util"' ELM_PNR_FAST='"$$fast"' \
	    finish' > $$log 2>&1; \
	fi || { echo "FAIL pnr $*"; tail -20 $$log; exit 1; }; \
	echo "PASS pnr $* (flow finished; make pnr-report reads it)"

# Full flow of one unit of the Management configuration with the settings of syn/config.mk;
# final reports in build/syn/<unit>/mgmt/reports/asap7/<unit>/mgmt/ (6_finish.rpt,
# 6_report.json).
pnr-unit-%:
	@mkdir -p $(SYN_BUILD)
	@echo "== pnr $* (mgmt), log in $(SYN_BUILD)/$*.mgmt.pnr.log"
	@$(call syn_orfs,$*,mgmt) finish > $(SYN_BUILD)/$*.mgmt.pnr.log 2>&1 || \
	  { echo "FAIL pnr $*"; tail -20 $(SYN_BUILD)/$*.mgmt.pnr.log; exit 1; }
	@echo "PASS pnr $* (mgmt)"

# The reader: every block of the table (or PNR_BLOCKS) with its netlist hash and its layout
# figures (syn/pnr_report.py); a finished layout of the current netlist is recorded in the
# results table (PNR_RESULTS); fails for a block without a clean result of its netlist.
pnr-report:
	@test -n "$(PNR_BLOCKS)" || test -s $(PNR_TABLE) || \
	  { echo "FAIL no block table $(PNR_TABLE) (make pnr-blocks)"; exit 1; }
	@ELM_WC_LIBS="$$($(call syn_orfs,elm_decode,mgmt) print-WC_LIB_FILES | \
	  sed -n 's/^WC_LIB_FILES: //p')" \
	ELM_BC_LIBS="$$($(call syn_orfs,elm_decode,mgmt) print-BC_LIB_FILES | \
	  sed -n 's/^BC_LIB_FILES: //p')" OPENROAD=$(OPENROAD) \
	$(PYTHON) $(SYN_DIR)/pnr_report.py --record $(PNR_RESULTS) --commit "$(PNR_COMMIT)" \
	  $(SYN_BUILD) $(or $(PNR_BLOCKS),$$(awk '$$4 ~ /^[0-9,]+$$/ { print $$1 }' $(PNR_TABLE)))
