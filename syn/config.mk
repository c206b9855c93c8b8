# OpenROAD flow design configuration of the Elmwood core, ASAP7, for one top: a unit
# (TOP = elm_decode, elm_rename, elm_rob, elm_commit, elm_frontend, elm_icache, elm_biu,
# elm_lsu, elm_issue, elm_fp_issue, elm_exu, elm_fp_exu, elm_fpu, elm_dcache, elm_mmu,
# elm_safety) or the whole core (TOP = elm_core_mgmt or elm_core_app). CFG = mgmt or app selects the configuration of a unit top (its Cfg parameter
# is set to elm_pkg::ElmCfgManagement or elm_pkg::ElmCfgApplication through the slang
# frontend); a core top carries its configuration in its name.
# Used through syn/syn.mk, which passes TOP, CFG, WORK_HOME and NUM_CORES; all paths below
# are derived from the location of this file, so it can be used from any working directory.

ELM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

TOP ?= elm_core_mgmt
CFG ?= mgmt

export PLATFORM         = asap7
export DESIGN_NAME      = $(TOP)
export DESIGN_NICKNAME  = $(TOP)
export FLOW_VARIANT     = $(CFG)

# ---------------------------------------------------------------------------------------------
# Sources
# ---------------------------------------------------------------------------------------------
ELM_CORE_TOPS := elm_core_mgmt elm_core_app
# The split-lock tops (syn/syn.mk synth-lockstep) are read from their file lists as core tops.
ELM_CORE_TOPS += elm_lockstep_mgmt elm_lockstep_app
ELM_PKG_FILES := $(ELM_ROOT)/rtl/pkg/elm_isa_pkg.sv $(ELM_ROOT)/rtl/pkg/elm_pkg.sv
ELM_COMMON    := $(sort $(wildcard $(ELM_ROOT)/rtl/common/*.sv))
# Units that translate addresses hold a TLB from the MMU folder.
ELM_TLB_UNITS := elm_icache elm_lsu

ifneq ($(filter $(TOP),$(ELM_CORE_TOPS)),)
  # Whole core: the configuration's file list, in its compile order.
  ELM_FLIST     := $(ELM_ROOT)/rtl/$(TOP).f
  export VERILOG_FILES = $(addprefix $(ELM_ROOT)/,\
    $(shell grep -v '^\s*\#' $(ELM_FLIST) | grep -v '^\s*$$'))
else
  # A unit top lives in the folder named after it, except where its folder is shared.
  ELM_UNIT_FOLDER_elm_fp_exu   := fpu
  ELM_UNIT_FOLDER_elm_fp_issue := issue
  # the lockstep comparator, timed alone (the two-core top is not a unit)
  ELM_UNIT_FOLDER_elm_ls_compare := lockstep
  ELM_UNIT_FOLDER_elm_dm := debug
  ELM_UNIT_DIR  := $(ELM_ROOT)/rtl/$(or $(ELM_UNIT_FOLDER_$(TOP)),$(patsubst elm_%,%,$(TOP)))
  ELM_UNIT_PKGS := $(sort $(wildcard $(ELM_UNIT_DIR)/*_pkg.sv))
  ELM_UNIT_SV   := $(filter-out $(ELM_UNIT_PKGS),$(sort $(wildcard $(ELM_UNIT_DIR)/*.sv)))
  ELM_UNIT_MMU  := $(if $(filter $(TOP),$(ELM_TLB_UNITS)),$(addprefix $(ELM_ROOT)/rtl/mmu/,\
    elm_tlb.sv elm_tlb_miss.sv elm_tlb_err.sv elm_mmu_err.sv))
  # The load-store unit's address triggers use the commit unit's trigger match.
  ELM_UNIT_EXTRA_elm_lsu := $(ELM_ROOT)/rtl/commit/elm_trig_match.sv
  export VERILOG_FILES = $(ELM_PKG_FILES) $(ELM_COMMON) $(ELM_UNIT_MMU) \
    $(ELM_UNIT_EXTRA_$(TOP)) $(ELM_UNIT_PKGS) $(ELM_UNIT_SV)
  ifeq ($(CFG),mgmt)
    ELM_CFG_PARAM := elm_pkg::ElmCfgManagement
  else ifeq ($(CFG),app)
    ELM_CFG_PARAM := elm_pkg::ElmCfgApplication
  else ifeq ($(CFG),app_tage)
    # Application sizes with the TAGE direction predictor (units other than the front end
    # are those of app)
    ELM_CFG_PARAM := elm_pkg::ElmCfgApplicationTage
  else
    $(error CFG must be mgmt, app or app_tage)
  endif
  # Parameters other than Cfg that elm_core gives a unit where they differ from the unit's
  # defaults, so that a unit netlist has the ports and constants of its instance in the core
  # (the stitched timing of syn/syn.mk checks every port name and width against the core).
  # The ROB takes the completion ports of the units, the FP side and the ECC check.
  ELM_UNIT_PARAMS_elm_rob := NumComplete \
    elm_pkg::elm_complete_ports($(ELM_CFG_PARAM))+elm_pkg::FpCompletePorts+1
  ELM_UNIT_PARAMS_elm_mmu := DcaClient elm_pkg::DcaPortMmu
  export VERILOG_TOP_PARAMS = Cfg $(ELM_CFG_PARAM) $(ELM_UNIT_PARAMS_$(TOP))
  # A layout block below unit TOP (syn/syn.mk synth-block-<block>; the blocks of the
  # block-by-block layout, doc/physical.rst): ELM_BLOCK names it and its flow folder. The flow
  # runs twice there: with ELM_BLOCK_STEP = extract it elaborates the unit (DESIGN_NAME = TOP)
  # and keeps the block's module (syn/block_extract.tcl, from the plan ELM_BLOCK_PLAN); then
  # synthesis and layout run on that module with DESIGN_NAME = ELM_BLOCK.
  ifneq ($(ELM_BLOCK),)
    export DESIGN_NICKNAME = $(ELM_BLOCK)
    export SYNTH_CANONICALIZE_TCL = $(ELM_ROOT)/syn/block_extract.tcl
    ifneq ($(ELM_BLOCK_STEP),extract)
      export DESIGN_NAME = $(ELM_BLOCK)
    endif
  endif
endif

# RAMs over 4,096 bits become fakeram macros (elm_ram_1p, elm_ram_1r1w).
export VERILOG_DEFINES = -D ELM_ASAP7_MACROS

# ---------------------------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
# Every array of the design outside the RAM wrappers' macro view is a register file by
# design: the issue-queue payloads and the FP register file are read by tens of ports at
# once and are written per entry. The frontend elaborates each array as registers rather
# than as an inferred memory, which the flow would refuse above its memory limit; arrays
# that are RAMs are fakeram macros instantiated by elm_ram_1p and elm_ram_1r1w.
export SYNTH_SLANG_ARGS   = --no-implicit-memories
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0
# Adders are mapped by the generic carry-lookahead map of the flow, not the platform's.
export ADDER_MAP_FILE     =

# ---------------------------------------------------------------------------------------------
# Constraints and corners
# ---------------------------------------------------------------------------------------------
# One SDC for every top: it finds clk_ref_i on a core top and times a unit on clk_i alone.
export SDC_FILE               = $(ELM_ROOT)/syn/elm_core.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Macro views: every fakeram and fakeregfile shape of the platform, so that whichever shape
# the RAM wrappers pick has its abstract and timing model.
ELM_PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
ELM_MACROS := $(sort $(basename $(notdir \
  $(wildcard $(ELM_PLATFORM_DIR)/lef/fakeram*.lef) \
  $(wildcard $(ELM_PLATFORM_DIR)/lef/fakeregfile*.lef))))
export ADDITIONAL_LEFS = $(foreach m,$(ELM_MACROS),$(ELM_PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ELM_MACROS),$(ELM_PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Slow corner (0.63 V, 100 C) for synthesis and sign-off; the fast corner for hold.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---------------------------------------------------------------------------------------------
# Floorplan and placement (used by the layout of a unit or of the Management core)
# ---------------------------------------------------------------------------------------------
# Units with wide interfaces are pin-limited at 40 %: the die perimeter must hold every port
# (two tracks apart on M4/M5), so they get a lower utilization. elm_biu (Management): 3,594
# port bits need a perimeter of 345 um, 291 um at 40 %.
ELM_UTIL_elm_decode := 25
ELM_UTIL_elm_biu    := 25
export CORE_UTILIZATION  ?= $(or $(ELM_UTIL_$(TOP)),40)
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2
export TNS_END_PERCENT   ?= 100
# Run-time settings of the layout of a block with slack (ELM_PNR_FAST = 1, set by syn/syn.mk
# from the block table: post-synthesis slack after repair_design at least PNR_FAST_SLACK):
# global placement without timing-driven passes, timing repair of the worst 5 % of violating
# end points and no last-gasp repair. Every sign-off check of the block is unchanged.
ifeq ($(ELM_PNR_FAST),1)
  export GPL_TIMING_DRIVEN = 0
  export TNS_END_PERCENT   = 5
  export SKIP_LAST_GASP    = 1
endif
