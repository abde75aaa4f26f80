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

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top regs-check mutants model clean help

all: lint elab test

help:
	@echo "make lint | elab | test | mutants | model | clean"

# LINT
lint: lint-verilator lint-slang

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

# PROTOCOL MODELS (outside CI)
-include model/model.mk

clean:
	rm -rf $(BUILD)
