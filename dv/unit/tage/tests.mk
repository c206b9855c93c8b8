# Unit test of the TAGE direction predictor (rtl/frontend/elm_tage*.sv) against its reference
# model, Application configuration with TAGE. Included by the top Makefile, which defines
# BUILD (build folder) and VERILATOR (command). Standalone, from the repository root:
#   make -f dv/unit/tage/tests.mk BUILD=build VERILATOR=verilator run-tage-unit
# Tests: tb_elm_tage on a random program (seeds 1 and 2), and on branch streams recorded from
# the Spike logs of top-level programs (TAGE_STREAM_TESTS; the stream is extracted by
# tage_stream.py from the program's Spike run, made with dv/scripts/run_test.py --spike-only).
# Each test is built once into $(BUILD)/unit/tage/ and its log written there.
# run-tage-unit runs every test, prints one line per test and a summary, and fails when any
# test fails or cannot be built or run.

TAGE_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TAGE_ROOT_DIR := $(TAGE_UNIT_DIR)/../../..
PYTHON ?= python3

TAGE_RTL_FILES := $(TAGE_ROOT_DIR)/rtl/pkg/elm_isa_pkg.sv $(TAGE_ROOT_DIR)/rtl/pkg/elm_pkg.sv \
	$(TAGE_ROOT_DIR)/rtl/common/elm_fifo.sv $(TAGE_ROOT_DIR)/rtl/common/elm_ram_1r1w.sv \
	$(TAGE_ROOT_DIR)/rtl/frontend/elm_fe_pkg.sv $(TAGE_ROOT_DIR)/rtl/frontend/elm_tage_pkg.sv \
	$(TAGE_ROOT_DIR)/rtl/frontend/elm_tage_hist.sv \
	$(TAGE_ROOT_DIR)/rtl/frontend/elm_tage_update.sv $(TAGE_ROOT_DIR)/rtl/frontend/elm_tage.sv
TAGE_TB_FILES := $(TAGE_UNIT_DIR)/tb_elm_tage_model.sv $(TAGE_UNIT_DIR)/tb_elm_tage.sv
TAGE_UNIT_OUT := $(BUILD)/unit/tage
TAGE_SIM_TIMEOUT := 900
TAGE_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	-Wno-WIDTHTRUNC -Wno-WIDTHEXPAND
TAGE_RANDOM_TESTS := random_1 random_2
# Packets of a random-program test (+packets of tb_elm_tage)
TAGE_RANDOM_PACKETS ?= 30000
TAGE_RANDOM_ARGS = +verilator+rand+reset+2 +packets=$(TAGE_RANDOM_PACKETS)
TAGE_STREAM_TESTS := perf_sort_hash perf_mispredict rand_1
TAGE_UNIT_TESTS := $(TAGE_RANDOM_TESTS) $(addprefix stream_,$(TAGE_STREAM_TESTS))

$(TAGE_UNIT_OUT)/Vtb_elm_tage: $(TAGE_RTL_FILES) $(TAGE_TB_FILES) $(TAGE_UNIT_DIR)/tests.mk
	@mkdir -p $(TAGE_UNIT_OUT)
	@echo "BUILD tb_elm_tage"
	@$(VERILATOR) $(TAGE_VFLAGS) --top-module tb_elm_tage --prefix Vtb_elm_tage \
		-Mdir $(TAGE_UNIT_OUT)/obj -o ../Vtb_elm_tage $(TAGE_RTL_FILES) $(TAGE_TB_FILES) \
		> $(TAGE_UNIT_OUT)/build.log 2>&1 \
		|| { tail -n 30 $(TAGE_UNIT_OUT)/build.log; exit 1; }

# Branch stream of a program: its Spike run (reference model only), then the extraction.
$(TAGE_UNIT_OUT)/streams/%.txt: $(TAGE_UNIT_DIR)/tage_stream.py
	@mkdir -p $(TAGE_UNIT_OUT)/streams
	@$(PYTHON) $(TAGE_ROOT_DIR)/dv/scripts/run_test.py --spike-only --tag tage_stream \
		--build $(TAGE_UNIT_OUT)/spike $* > $(TAGE_UNIT_OUT)/streams/$*.spike.out 2>&1 \
		|| { tail -n 5 $(TAGE_UNIT_OUT)/streams/$*.spike.out; exit 1; }
	@$(PYTHON) $(TAGE_UNIT_DIR)/tage_stream.py \
		$(TAGE_UNIT_OUT)/spike/tests/$*-tage_stream/spike_commits.log $@

# Pass only when the binary exits 0 and its last result line is "PASS tb_elm_tage".
define TAGE_RUN
	@mkdir -p $(TAGE_UNIT_OUT)/$(1)
	@cd $(TAGE_UNIT_OUT)/$(1) && \
	timeout $(TAGE_SIM_TIMEOUT) ../Vtb_elm_tage $(2) > sim.log 2>&1; rc=$$$$?; \
	last=$$$$(grep -E '^(PASS|FAIL) ' sim.log | tail -n 1); \
	if [ $$$$rc -eq 0 ] && [ "$$$$last" = "PASS tb_elm_tage" ]; then \
	  echo "PASS tage.$(1)"; \
	else \
	  tail -n 20 sim.log; echo "FAIL tage.$(1): exit code $$$$rc, see $(TAGE_UNIT_OUT)/$(1)/sim.log"; \
	  exit 1; \
	fi
endef

define TAGE_RANDOM_RULE
.PHONY: run-tage-$(1)
run-tage-$(1): $(TAGE_UNIT_OUT)/Vtb_elm_tage
	$(call TAGE_RUN,$(1),+verilator+seed+$(patsubst random_%,%,$(1)) $(TAGE_RANDOM_ARGS))
endef

define TAGE_STREAM_RULE
.PHONY: run-tage-stream_$(1)
run-tage-stream_$(1): $(TAGE_UNIT_OUT)/Vtb_elm_tage $(TAGE_UNIT_OUT)/streams/$(1).txt
	$(call TAGE_RUN,stream_$(1),+stream=$(abspath $(TAGE_UNIT_OUT))/streams/$(1).txt)
endef

$(foreach t,$(TAGE_RANDOM_TESTS),$(eval $(call TAGE_RANDOM_RULE,$(t))))
$(foreach t,$(TAGE_STREAM_TESTS),$(eval $(call TAGE_STREAM_RULE,$(t))))

.PHONY: build-tage-unit run-tage-unit
build-tage-unit: $(TAGE_UNIT_OUT)/Vtb_elm_tage

# Runs every test even when one fails (a failed build counts as a failed test).
run-tage-unit:
	@pass=0; fail=0; failed=""; \
	for t in $(TAGE_UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory -f $(TAGE_UNIT_DIR)/tests.mk \
	      BUILD=$(BUILD) VERILATOR="$(VERILATOR)" PYTHON="$(PYTHON)" run-tage-$$t; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$t"; \
	  fi; \
	done; \
	echo "tage unit: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] || { echo "failed:$$failed"; exit 1; }
