# Elmwood core: lint, elaboration and test targets. Run from the repository root.
# make lint  - Verilator -Wall and slang on each configuration, Verible format check
# make elab  - Yosys (read_slang) elaboration of each configuration and of the split-lock tops
#              of ELAB_LS_CONFIGS, with structural checks
# make test  - unit tests and the top-level suite; ends with "N passed, N failed"
# make coverage - line, branch and functional coverage of both configurations (report in
#               $(BUILD)/coverage/report.txt), see doc/testplan.rst
# make formal  - SymbiYosys proofs of the common control cells and checks of six units
#               (dv/formal: complete or bounded, as the table says), summary table
# make mutants - the one-line RTL faults of dv/mutants/mutants.tsv, each run against its test
# make synth / make pnr - ASAP7 synthesis and layout (outside CI), see doc/physical.rst
# make gls-reset / make gls-test - netlist checks of the Management core (outside CI), see
#              dv/gls/gls.mk and doc/physical.rst

BUILD     ?= build
VERILATOR ?= verilator
PYTHON    ?= python3
CONFIGS   := app mgmt
# Lint also covers the TAGE configuration's top (next release)
LINT_CONFIGS := $(CONFIGS) app_tage
# Split-lock tops elaborated by make elab (elm_lockstep_<cfg>); the Application one did not end
# within 26 minutes (doc/lockstep.rst) and is left out
ELAB_LS_CONFIGS := mgmt
VERIBLE_FLAGS := --flagfile=lint/verible.flags

RTL_SV := $(shell find rtl -name '*.sv' | sort)
DV_SV  := $(shell find dv -name '*.sv' | sort)

.PHONY: all lint lint-verilator lint-slang lint-lockstep lint-format elab test unit-tests \
        top-tests coverage formal mutants clean

all: lint elab test

# ---------------------------------------------------------------------------------------------
# lint
# ---------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format lint-lockstep

# Every configuration at once; each log is printed whole and a failure of any fails.
lint-verilator:
	@mkdir -p $(BUILD)/lint
	@for c in $(LINT_CONFIGS); do \
	  ( $(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/elm_core_$$c.f \
	    --top-module elm_core_$$c > $(BUILD)/lint/verilator_$$c.log 2>&1; \
	    echo $$? > $(BUILD)/lint/verilator_$$c.rc ) & \
	done; wait; fail=0; for c in $(LINT_CONFIGS); do \
	  echo "== verilator lint elm_core_$$c"; cat $(BUILD)/lint/verilator_$$c.log; \
	  test "$$(cat $(BUILD)/lint/verilator_$$c.rc)" = 0 || fail=1; \
	done; exit $$fail

lint-slang:
	@for c in $(LINT_CONFIGS); do \
	  echo "== slang elm_core_$$c"; \
	  slang -q -f rtl/elm_core_$$c.f --top elm_core_$$c || exit 1; \
	done

# The split-lock tops (two cores): Verilator -Wall (with the waivers of rtl/lockstep) and slang.
lint-lockstep:
	@mkdir -p $(BUILD)/lint
	@for c in $(CONFIGS); do \
	  ( $(VERILATOR) --lint-only -Wall lint/verilator.vlt rtl/lockstep/elm_lockstep.vlt \
	    -f rtl/elm_lockstep_$$c.f --top-module elm_lockstep_$$c \
	    > $(BUILD)/lint/verilator_lockstep_$$c.log 2>&1; \
	    echo $$? > $(BUILD)/lint/verilator_lockstep_$$c.rc ) & \
	done; wait; fail=0; for c in $(CONFIGS); do \
	  echo "== verilator lint elm_lockstep_$$c"; cat $(BUILD)/lint/verilator_lockstep_$$c.log; \
	  test "$$(cat $(BUILD)/lint/verilator_lockstep_$$c.rc)" = 0 || fail=1; \
	  echo "== slang elm_lockstep_$$c"; \
	  slang -q -f rtl/elm_lockstep_$$c.f --top elm_lockstep_$$c || fail=1; \
	done; exit $$fail

lint-format:
	@echo "== verible format check"
	@fail=0; for f in $(RTL_SV) $(DV_SV); do \
	  verible-verilog-format $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "format: $$f"; fail=1; }; \
	done; exit $$fail

# ---------------------------------------------------------------------------------------------
# elab
# ---------------------------------------------------------------------------------------------
# Both configurations at once; a failure of either fails (its log tail is printed). Then the
# split-lock tops of ELAB_LS_CONFIGS (two cores each), at once.
elab:
	@mkdir -p $(BUILD)/elab
	@for c in $(CONFIGS); do \
	  ( TMPDIR=/tmp CONFIG=$$c ELAB_DIR=$(BUILD)/elab yosys -q -l $(BUILD)/elab/elm_core_$$c.log \
	    -c syn/elab.tcl > $(BUILD)/elab/elm_core_$$c.out 2>&1; \
	    echo $$? > $(BUILD)/elab/elm_core_$$c.rc ) & \
	done; wait; fail=0; for c in $(CONFIGS); do \
	  echo "== yosys elaboration elm_core_$$c"; \
	  if test "$$(cat $(BUILD)/elab/elm_core_$$c.rc)" = 0; then \
	    grep '^ELAB PASS' $(BUILD)/elab/elm_core_$$c.out || { echo "no PASS line"; fail=1; }; \
	  else tail -20 $(BUILD)/elab/elm_core_$$c.out; fail=1; fi; \
	done; \
	for c in $(ELAB_LS_CONFIGS); do \
	  t=elm_lockstep_$$c; \
	  ( TMPDIR=/tmp CONFIG=$$c ELAB_TOP=$$t ELAB_DIR=$(BUILD)/elab yosys -q \
	    -l $(BUILD)/elab/$$t.log -c syn/elab.tcl > $(BUILD)/elab/$$t.out 2>&1; \
	    echo $$? > $(BUILD)/elab/$$t.rc ) & \
	done; wait; for c in $(ELAB_LS_CONFIGS); do \
	  t=elm_lockstep_$$c; echo "== yosys elaboration $$t"; \
	  if test "$$(cat $(BUILD)/elab/$$t.rc)" = 0; then \
	    grep '^ELAB PASS' $(BUILD)/elab/$$t.out || { echo "no PASS line"; fail=1; }; \
	  else tail -20 $(BUILD)/elab/$$t.out; fail=1; fi; \
	done; exit $$fail

# ---------------------------------------------------------------------------------------------
# test
# ---------------------------------------------------------------------------------------------
# Every unit testbench folder brings its own tests.mk.
include $(sort $(wildcard dv/unit/*/tests.mk))
include dv/tests/tests.mk

# The suite schedules its own work on every core (TEST_JOBS places, default nproc): a test
# starts when the model builds it needs are done, the longest work first (dv/suite/run_suite.py).
TEST_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

test:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/suite/run_suite.py --build $(BUILD) --verilator $(VERILATOR) \
	  --python $(PYTHON) --jobs $(TEST_JOBS)

# ---------------------------------------------------------------------------------------------
# coverage
# ---------------------------------------------------------------------------------------------
# Coverage models of both configurations (dv/cov/cov.mk: --coverage-line --coverage-user),
# then dv/cov/cov_report.py runs the suite lines matching COV_SELECT on them (top-level
# programs on the models, unit testbenches rebuilt with the coverage options), merges the
# coverage with verilator_coverage and writes $(BUILD)/coverage/report.txt. Fails when a run
# fails, a report section is missing, lines or branches are below 90 % or a test plan cover
# point has no hit. COV_JOBS runs at a time; COV_BUILD_JOBS Verilator build threads (apart
# from COV_JOBS: the threads are on the Verilator command line, so a change rebuilds the
# models, while models already built from the same sources and options are reused).
COV_JOBS ?= 4
COV_BUILD_JOBS ?= 2
COV_SELECT ?= .

coverage:
	@mkdir -p $(BUILD)/coverage
	@$(MAKE) --no-print-directory -f dv/cov/cov.mk BUILD=$(BUILD)/coverage \
	  VERILATOR=$(VERILATOR) COV_BUILD_JOBS=$(COV_BUILD_JOBS) dv-build-cov-app dv-build-cov-mgmt
	@$(PYTHON) dv/cov/cov_report.py --build $(BUILD)/coverage --verilator $(VERILATOR) \
	  --python $(PYTHON) --jobs $(COV_JOBS) --select '$(COV_SELECT)'

# ---------------------------------------------------------------------------------------------
# formal, mutants (see doc/signoff.rst)
# ---------------------------------------------------------------------------------------------
FORMAL_JOBS ?= 2
MUTANT_JOBS ?= 4
MUTANT_BUILDS ?= 2
MUTANT_SIMS ?= 2

# Every task must end PROVED (mode prove) or BOUNDED (mode bmc, to its depth), or be a listed
# known failure that still fails; an undecided, failed or missing result fails the target.
formal:
	@mkdir -p $(BUILD)/formal
	@TMPDIR=/tmp $(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# Fails when a mutant survives unwaived, or a mutant cannot be applied, built or run.
mutants:
	@mkdir -p $(BUILD)/mutants
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --builds $(MUTANT_BUILDS) --sims $(MUTANT_SIMS) --verilator $(VERILATOR) --python $(PYTHON)

# ---------------------------------------------------------------------------------------------
# synth, pnr (outside CI; OpenROAD flow in $(FLOW_HOME)): see doc/physical.rst
# ---------------------------------------------------------------------------------------------
include syn/syn.mk
include dv/gls/gls.mk

clean:
	rm -rf $(BUILD)
