# Cangzhou-HiZ build and test entry points

SHELL := /bin/bash
NPROC ?= $(shell nproc)
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 8 ? 8 : n )))
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
export TMPDIR ?= /tmp

TOP_F := rtl/cz_top.f
UNITS := cmd axi clear meta hiz tile ds

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top regs-check mutants model formal clean help

all: lint elab test

help:
	@echo "make lint | elab | test | mutants | model | clean"

# LINT
lint: lint-verilator lint-slang lint-macros

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module cz_top syn/lint.vlt -f $(TOP_F)
	@echo "verilator lint clean"

lint-slang:
	@mkdir -p $(BUILD)
	$(SLANG) --top cz_top -f $(TOP_F) 2>&1 | tee $(BUILD)/slang.log
	@! grep -E "(warning|error):" $(BUILD)/slang.log
	@echo "slang lint clean"

# ELABORATION
elab:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log syn/elab.ys
	@echo "yosys elaboration clean"

# TESTS
test:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) dv/regress.list

test-unit:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) --kind unit dv/regress.list

test-top:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) --kind top dv/regress.list

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants dv/mutants.tsv

# FORMAL
# DDPCM codec at Side 4, Width 16 (see the codec microarchitecture note). Anything but PASS fails.
SBY ?= sby
FORMAL_DDPCM := dv/formal/ddpcm
FORMAL_WORK := $(abspath $(BUILD)/formal)
FORMAL_TASKS := flow bounds order identity_raw cover

# The tasks run side by side and each one's status is checked after all have ended.
formal:
	@mkdir -p $(FORMAL_WORK)
	@for task in $(FORMAL_TASKS); do \
	  echo "sby ddpcm $$task"; \
	  ( cd $(FORMAL_DDPCM) && $(SBY) -f -d $(FORMAL_WORK)/ddpcm_$$task cz_ddpcm.sby $$task ) \
	    > $(FORMAL_WORK)/ddpcm_$$task.log 2>&1 & \
	done; wait
	@for task in $(FORMAL_TASKS); do \
	  tail -n 4 $(FORMAL_WORK)/ddpcm_$$task.log; \
	  grep -qx "PASS.*" $(FORMAL_WORK)/ddpcm_$$task/status 2>/dev/null \
	    || { echo "ddpcm $$task: no PASS (see $(FORMAL_WORK)/ddpcm_$$task.log)"; exit 1; }; \
	done
	@echo "formal proofs passed"

# PROTOCOL MODELS (outside CI)
-include model/model.mk

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# The stock flow runs from $(FLOW_HOME) on ASAP7. Timing is reported, not gated.
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_CORES ?= 2
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)
SYN_RESULTS = $(SYN_WORK)/results/asap7/cz_top/base
SYN_REPORTS = $(SYN_WORK)/reports/asap7/cz_top/base
SYN_MODELS := rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeregfile_128x64.sv
STA ?= sta

.PHONY: synth synth-timing lint-macros

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	@$(MAKE) --no-print-directory synth-timing

synth-timing:
	@test -s $(SYN_RESULTS)/1_2_yosys.v || { echo "no synthesized netlist"; exit 1; }
	@test -s $(SYN_REPORTS)/synth_stat.txt || { echo "no synthesis statistics"; exit 1; }
	CZ_SYN_LIBS="$$($(SYN_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES://')" \
	CZ_SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v CZ_SYN_SDC=syn/constraints.sdc \
	  $(STA) -no_init -no_splash -exit syn/synth_timing.tcl > $(SYN_WORK)/timing.rpt 2>&1
	@for section in "== WORST PATH" "== WORST ENDPOINTS" "== SUMMARY" "Startpoint:" "^tns " "^wns "; do \
	  grep -q "$$section" $(SYN_WORK)/timing.rpt || { echo "timing report lacks '$$section'"; exit 1; }; \
	done
	@! grep -E "^(Error|\[ERROR)" $(SYN_WORK)/timing.rpt
	@grep -E "cells$$|Chip area" $(SYN_REPORTS)/synth_stat.txt | tail -2
	@echo "macros $$(grep -cE '^ *(fakeram7|fakeregfile)_[0-9x]+ ' $(SYN_RESULTS)/1_2_yosys.v)"
	@grep -E "^(tns|wns|violating)" $(SYN_WORK)/timing.rpt
	@echo "timing report in $(SYN_WORK)/timing.rpt"

lint-macros:
	$(VERILATOR) --lint-only -Wall --top-module cz_top syn/lint.vlt -DCZ_ASAP7_MACROS $(SYN_MODELS) -f $(TOP_F)
	@mkdir -p $(BUILD)
	$(SLANG) --top cz_top -DCZ_ASAP7_MACROS -f $(TOP_F) $(SYN_MODELS) 2>&1 | tee $(BUILD)/slang_macros.log
	@! grep -E "(warning|error):" $(BUILD)/slang_macros.log
	@echo "macro build lint clean"
