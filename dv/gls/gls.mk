# Netlist checks of the Management core (outside CI; Icarus, Yosys, Spike, the OpenROAD flow's
# ASAP7 cell models in FLOW_HOME). Included from the repository Makefile (needs syn/syn.mk
# first: SYN_BUILD, SYN_UNITS, STITCH_BUILD). The netlist is the stitched core of
# make -f syn/syn.mk synth-core-units CFG=mgmt: the glue of stitch-core and the 16 unit
# netlists of synth-units, in SYN_BUILD; a missing netlist fails the target.
#
# make gls-reset  every flop X, reset, the control outputs known (dv/gls/tb_gls_reset.v)
# make gls-test   the program dv/gls/gls_smoke.S on the netlist; its device-region stores
#                 compared with Spike's (dv/gls/tb_gls_test.v, dv/gls/gls_tools.py)
# Models: the platform's standard-cell models where they lie (none copied), the RAM macros'
# models of dv/gls/elm_gls_macros.v (the platform's are not usable, see that file).
# Outputs in GLS_BUILD: *.vvp (the Icarus models), *.log, PASS or FAIL as the last line.

GLS_BUILD   ?= $(abspath $(BUILD))/gls
GLS_DIR     := $(SYN_ROOT)/dv/gls
IVERILOG    ?= iverilog
VVP         ?= vvp
YOSYS       ?= yosys
GLS_CROSS   ?= riscv64-unknown-elf-
# Icarus run limit of the program test, core cycles
GLS_MAX_CYCLES ?= 20000

GLS_CELLS    = $(sort $(wildcard \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_GLUE    ?= $(SYN_BUILD)/stitch/mgmt/glue/results/asap7/elm_core_mgmt/mgmt/1_2_yosys.v
GLS_UNIT_NETLISTS = $(foreach u,$(SYN_UNITS),\
  $(SYN_BUILD)/$(u)/mgmt/results/asap7/$(u)/mgmt/1_2_yosys.v)
GLS_NETLISTS = $(GLS_GLUE) $(GLS_UNIT_NETLISTS)
GLS_PKGS     = $(SYN_ROOT)/rtl/pkg/elm_isa_pkg.sv $(SYN_ROOT)/rtl/pkg/elm_pkg.sv
# -gno-specify: the cells' timing checks are not evaluated (zero-delay simulation)
GLS_IVFLAGS  = -g2012 -gno-specify -Wno-timescale

.PHONY: gls-netlist gls-reset gls-test

# The netlist and the cell models must exist; the port fields in plain Verilog (Yosys) and the
# port widths of the core from its glue netlist.
gls-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gls: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@test -n "$(GLS_CELLS)" || { echo "FAIL gls: no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }
	@missing=0; for f in $(GLS_NETLISTS); do \
	  [ -s $$f ] || { echo "FAIL gls: missing netlist $$f"; missing=1; }; \
	done; [ $$missing -eq 0 ] || \
	  { echo "FAIL gls: make -f syn/syn.mk synth-core-units CFG=mgmt builds it"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	@$(YOSYS) -q -p "read_slang $(GLS_PKGS) $(GLS_DIR)/elm_gls_ports.sv --top elm_gls_ports; \
	  proc; opt_clean; write_verilog -noattr $(GLS_BUILD)/elm_gls_ports.v" \
	  > $(GLS_BUILD)/ports.log 2>&1 || { cat $(GLS_BUILD)/ports.log; exit 1; }
	@$(PYTHON) $(GLS_DIR)/gls_tools.py widths $(GLS_GLUE) elm_core_mgmt \
	  > $(GLS_BUILD)/elm_gls_widths.vh
	@echo "gls: netlist of $(words $(GLS_NETLISTS)) files (glue and units) in $(SYN_BUILD)"

# Icarus model of a testbench: $(call gls_model,<tb top>)
define gls_model
	@echo "== Icarus model $(1), log in $(GLS_BUILD)/$(1).build.log"
	@/usr/bin/env time -v $(IVERILOG) $(GLS_IVFLAGS) -s $(1) -o $(GLS_BUILD)/$(1).vvp \
	  $(GLS_BUILD)/elm_gls_widths.vh $(GLS_DIR)/$(1).v $(GLS_DIR)/elm_gls_axi_mem.v \
	  $(GLS_BUILD)/elm_gls_ports.v $(GLS_DIR)/elm_gls_macros.v $(GLS_CELLS) $(GLS_NETLISTS) \
	  > $(GLS_BUILD)/$(1).build.log 2>&1 || { tail -20 $(GLS_BUILD)/$(1).build.log; exit 1; }
	@grep -E 'Maximum resident|Elapsed' $(GLS_BUILD)/$(1).build.log
endef

gls-reset: gls-netlist
	$(call gls_model,tb_gls_reset)
	@echo "== run, log in $(GLS_BUILD)/gls_reset.log"
	@/usr/bin/env time -v $(VVP) -n $(GLS_BUILD)/tb_gls_reset.vvp \
	  > $(GLS_BUILD)/gls_reset.log 2>&1; \
	  grep -E 'Maximum resident|Elapsed' $(GLS_BUILD)/gls_reset.log; \
	  grep -E '^(PASS|FAIL) gls_reset' $(GLS_BUILD)/gls_reset.log || \
	    { echo "FAIL gls_reset: no verdict (see $(GLS_BUILD)/gls_reset.log)"; exit 1; }; \
	  grep -q '^PASS gls_reset' $(GLS_BUILD)/gls_reset.log

# Program test: the ELF, Spike's commit log, the memory image, the netlist run, the comparison.
gls-test: gls-netlist
	@$(GLS_CROSS)gcc -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -static \
	  -T $(SYN_ROOT)/dv/sw/link.ld -o $(GLS_BUILD)/gls_smoke.elf $(GLS_DIR)/gls_smoke.S
	@spike=$$($(PYTHON) $(SYN_ROOT)/dv/scripts/find_spike.py) || exit 1; \
	  $$spike --isa=rv64imafdc_zicsr_zifencei_zicntr -m0x60000000:0x1000,0x80000000:0x10000000 \
	  --log-commits $(GLS_BUILD)/gls_smoke.elf > $(GLS_BUILD)/gls_smoke.spike.log 2>&1 || \
	  { echo "FAIL gls_test: Spike did not pass the program"; \
	    tail -5 $(GLS_BUILD)/gls_smoke.spike.log; exit 1; }
	@$(PYTHON) $(GLS_DIR)/gls_tools.py image $(GLS_BUILD)/gls_smoke.elf $(GLS_CROSS) \
	  > $(GLS_BUILD)/gls_smoke.hex
	$(call gls_model,tb_gls_test)
	@echo "== run, log in $(GLS_BUILD)/gls_test.log"
	@/usr/bin/env time -v $(VVP) -n $(GLS_BUILD)/tb_gls_test.vvp \
	  +gls_image=$(GLS_BUILD)/gls_smoke.hex +max_cycles=$(GLS_MAX_CYCLES) \
	  > $(GLS_BUILD)/gls_test.log 2>&1; \
	  grep -E 'Maximum resident|Elapsed' $(GLS_BUILD)/gls_test.log; \
	  $(PYTHON) $(GLS_DIR)/gls_tools.py compare $(GLS_BUILD)/gls_smoke.spike.log \
	    $(GLS_BUILD)/gls_test.log
