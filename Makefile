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
# A simulation log with any of these lines failed, whatever its exit status
# (scripts/regress.py uses the same pattern).
SIM_FAIL_PATTERN := %Error|%Fatal|Assertion failed|assertion .* failed|TEST FAILED
UNITS := cmd axi clear meta hiz tile ds

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top coverage regs-check mutants model formal clean help

all: lint elab test

help:
	@echo "make lint | elab | test | coverage | mutants | model | clean"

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
# Every test build carries coverage, so make coverage only merges what make
# test wrote. JOBS counts processors: a build takes two, a run one.
test:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) --coverage dv/regress.list

test-unit:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) --coverage --kind unit dv/regress.list

test-top:
	$(PYTHON) scripts/regress.py --jobs $(JOBS) --build $(BUILD) --coverage --kind top dv/regress.list

# COVERAGE
# Line and branch coverage of rtl/ over the last make test, the RTL's cover
# properties, and the test plan's cover points in dv/cover_points.list.
# Exclusions are in dv/coverage_waivers.txt.
coverage:
	@mkdir -p $(BUILD)/coverage
	set -o pipefail; $(PYTHON) scripts/coverage.py --build $(BUILD) dv/regress.list \
	  | tee $(BUILD)/coverage/summary.txt

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants --seed-build $(BUILD) dv/mutants.tsv

# FORMAL
# Every proof is one task of an sby file below dv/formal, written as
# <folder>/<file>.sby:<task>. Each folder's formal.mk adds its tasks to
# FORMAL_RUNS. The tasks run FORMAL_JOBS at a time, and each one's status is
# checked after all have ended. Anything but PASS fails.
SBY ?= sby
FORMAL_WORK := $(abspath $(BUILD)/formal)
FORMAL_JOBS ?= $(JOBS)
FORMAL_RUNS :=
include $(sort $(wildcard dv/formal/*/formal.mk))

formal:
	@mkdir -p $(FORMAL_WORK)
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c ' \
	  run={}; file=$${run%%:*}; task=$${run##*:}; dir=$$(dirname $$file); \
	  name=$$(basename $$dir)_$$task; echo "sby $$name"; \
	  cd dv/formal/$$dir && $(SBY) -f -d $(FORMAL_WORK)/$$name $$(basename $$file) $$task \
	    > $(FORMAL_WORK)/$$name.log 2>&1; true'
	@status=0; for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; name=$$(basename $$(dirname $$file))_$$task; \
	  tail -n 4 $(FORMAL_WORK)/$$name.log; \
	  grep -qx "PASS.*" $(FORMAL_WORK)/$$name/status 2>/dev/null \
	    || { echo "$$name: no PASS (see $(FORMAL_WORK)/$$name.log)"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "formal proofs passed"; exit $$status

# PROTOCOL MODELS (outside CI)
-include model/model.mk

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# The stock flow runs from $(FLOW_HOME) on ASAP7. Timing is reported, not gated.
# UNIT=<name> synthesizes one unit on its own, with its own SDC written from
# syn/constraints.sdc. A unit of two modules (codec) runs them in turn.
# Without UNIT the chip is built from its units: each unit of SYN_CHIP_UNITS is
# synthesized on its own, SYN_JOBS at a time, the top is synthesized with those
# units as black boxes, and the joined netlist is timed against the chip's SDC.
SYN_WORK := $(abspath $(BUILD)/syn)
SYN_CORES ?= 2
SYN_JOBS ?= 2
SYN_TOP_cmd := cz_cmd
SYN_TOP_meta := cz_meta_cache
SYN_TOP_hiz := cz_hiz
SYN_TOP_tile := cz_tile_cache
SYN_TOP_ds := cz_ds
SYN_TOP_export := cz_ds_export
SYN_TOP_axi := cz_axi_mst
SYN_TOP_clear := cz_clear
SYN_TOP_sb := cz_sb
SYN_TOP_codec := cz_ddpcm_enc cz_ddpcm_dec
SYN_TOP_join := cz_pkt_join
SYN_TOP_pwr := cz_pwr
SYN_CHIP_UNITS := tile clear sb meta ds axi cmd hiz export
SYN_INST_cmd := u_cmd
SYN_INST_meta := u_meta_cache
SYN_INST_hiz := u_hiz
SYN_INST_tile := u_tile_cache
SYN_INST_ds := u_ds
SYN_INST_export := u_ds_export
SYN_INST_axi := u_axi_mst
SYN_INST_clear := u_clear
SYN_INST_sb := u_sb
SYN_CHIP_BLACKBOXES := $(foreach unit,$(SYN_CHIP_UNITS),$(SYN_TOP_$(unit)))
SYN_TOPS := $(if $(UNIT),$(SYN_TOP_$(UNIT)),cz_top)
SYN_TOP ?= $(firstword $(SYN_TOPS))
SYN_SDC = $(if $(filter cz_top,$(SYN_TOP)),$(abspath syn/constraints.sdc),$(SYN_WORK)/$(SYN_TOP).sdc)
# The flow's rule for the netlist names two targets, so a parallel make would
# run Yosys twice into the same files. The flow itself always runs serially.
SYN_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
	CZ_SYN_TOP=$(SYN_TOP) CZ_SYN_UNIT_SDC=$(filter-out $(abspath syn/constraints.sdc),$(SYN_SDC)) \
	CZ_SYN_BLACKBOXES="$(if $(filter cz_top,$(SYN_TOP)),$(SYN_CHIP_BLACKBOXES))"
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base
SYN_TIMING = $(SYN_WORK)/$(SYN_TOP)_timing.rpt
SYN_NETLIST = $(if $(filter cz_top,$(SYN_TOP)),$(SYN_WORK)/cz_top_chip.v,$(SYN_RESULTS)/1_2_yosys.v)
SYN_MODELS := rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeregfile_32x46.sv \
	rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_128x64.sv
STA ?= sta

.PHONY: synth synth-chip synth-chip-units synth-one synth-timing synth-sdc lint-macros

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	@test -n "$(SYN_TOPS)" || { echo "unknown UNIT '$(UNIT)'"; exit 1; }
	@if [ -z "$(UNIT)" ]; then \
	  $(MAKE) --no-print-directory synth-chip || exit 1; \
	else \
	  for top in $(SYN_TOPS); do \
	    $(MAKE) --no-print-directory synth-one SYN_TOP=$$top || exit 1; \
	  done; \
	fi

synth-one: synth-sdc
	@mkdir -p $(SYN_WORK)
	@start=$$(date +%s); \
	$(SYN_FLOW) synth || exit 1; \
	echo "$(SYN_TOP) synthesis took $$(( ($$(date +%s) - start + 30) / 60 )) min" | tee $(SYN_WORK)/$(SYN_TOP)_time.txt
	@$(MAKE) --no-print-directory synth-timing SYN_TOP=$(SYN_TOP)

# CHIP
# Unit module names are unique in the joined netlist, because the front end
# names every kept submodule after its instance path below the unit's top.
synth-chip-units: $(addprefix synth-unit-,$(SYN_CHIP_UNITS))

synth-unit-%:
	@$(MAKE) --no-print-directory synth-one SYN_TOP=$(SYN_TOP_$*)

synth-chip:
	@mkdir -p $(SYN_WORK)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-chip-units || exit 1; \
	$(MAKE) --no-print-directory SYN_TOP=cz_top synth-sdc || exit 1; \
	$(MAKE) --no-print-directory SYN_TOP=cz_top synth-glue || exit 1; \
	echo "cz_top synthesis took $$(( ($$(date +%s) - start + 30) / 60 )) min" | tee $(SYN_WORK)/cz_top_time.txt
	$(PYTHON) syn/join_netlists.py --out $(SYN_WORK)/cz_top_chip.v \
	  $(SYN_WORK)/results/asap7/cz_top/base/1_2_yosys.v \
	  $(foreach unit,$(SYN_CHIP_UNITS),$(SYN_WORK)/results/asap7/$(SYN_TOP_$(unit))/base/1_2_yosys.v)
	@$(MAKE) --no-print-directory synth-timing SYN_TOP=cz_top

# The flow's next step reads the netlist into OpenROAD, which has no view of
# the black boxes, so the top's run stops at the synthesized netlist.
synth-glue:
	$(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v

# A unit's ports get the same budgets as the chip's, and its exceptions are
# the chip's exceptions for the ports it has.
synth-sdc:
	@mkdir -p $(SYN_WORK)
	@if [ "$(SYN_TOP)" != cz_top ]; then \
	  sed 's/^current_design .*/current_design $(SYN_TOP)/' syn/constraints.sdc > $(SYN_SDC).tmp; \
	  cmp -s $(SYN_SDC).tmp $(SYN_SDC) && rm $(SYN_SDC).tmp || mv $(SYN_SDC).tmp $(SYN_SDC); \
	fi

synth-timing: synth-sdc
	@test -s $(SYN_NETLIST) || { echo "no synthesized netlist"; exit 1; }
	@test -s $(SYN_REPORTS)/synth_stat.txt || { echo "no synthesis statistics"; exit 1; }
	CZ_SYN_LIBS="$$($(SYN_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES://')" \
	CZ_SYN_NETLIST=$(SYN_NETLIST) CZ_SYN_SDC=$(SYN_SDC) CZ_SYN_TOP=$(SYN_TOP) \
	  $(STA) -no_init -no_splash -exit syn/synth_timing.tcl > $(SYN_TIMING) 2>&1
	@for section in "== WORST PATH" "== WORST ENDPOINTS" "== WORST REGISTER PATH" "== SUMMARY" "== UNITS" "Startpoint:" "^tns " "^wns " "^worst slack " "^recovery removal checks "; do \
	  grep -q "$$section" $(SYN_TIMING) || { echo "timing report lacks '$$section'"; exit 1; }; \
	done
	@! grep -E "^(Error|\[ERROR)|^Warning: .*(not found|unknown)" $(SYN_TIMING)
	set -o pipefail; $(PYTHON) syn/synth_summary.py --top $(SYN_TOP) --stat $(SYN_REPORTS)/synth_stat.txt \
	  $(if $(filter cz_top,$(SYN_TOP)),$(foreach unit,$(SYN_CHIP_UNITS),--unit $(SYN_INST_$(unit))=$(SYN_TOP_$(unit))=$(SYN_WORK)/reports/asap7/$(SYN_TOP_$(unit))/base/synth_stat.txt)) \
	  --timing $(SYN_TIMING) --time $(SYN_WORK)/$(SYN_TOP)_time.txt \
	  | tee $(SYN_WORK)/$(SYN_TOP)_summary.txt
	@echo "timing report in $(SYN_TIMING)"

lint-macros:
	$(VERILATOR) --lint-only -Wall --top-module cz_top syn/lint.vlt -DCZ_ASAP7_MACROS $(SYN_MODELS) -f $(TOP_F)
	@mkdir -p $(BUILD)
	$(SLANG) --top cz_top -DCZ_ASAP7_MACROS -f $(TOP_F) $(SYN_MODELS) 2>&1 | tee $(BUILD)/slang_macros.log
	@! grep -E "(warning|error):" $(BUILD)/slang_macros.log
	@echo "macro build lint clean"

# LAYOUT (outside CI)
# make pnr RUN=<run> takes one run of the table through the stock flow to a
# routed layout, times it at WC and BC and checks it with syn/pnr_check.py.
# make pnr runs the whole table in turn. Every run reads syn/config.mk, and
# its layout SDC is syn/constraints.sdc with the unit's reset timed from the
# chip's reset synchronizer (syn/pnr_reset.sdc) instead of false-pathed.
PNR_WORK ?= $(abspath $(BUILD)/pnr)
PNR_CORES ?= 4
PNR_RUNS := hiz export cmd axi join pwr
PNR_TOP_hiz := $(SYN_TOP_hiz)
PNR_TOP_export := $(SYN_TOP_export)
PNR_TOP_cmd := $(SYN_TOP_cmd)
PNR_TOP_axi := $(SYN_TOP_axi)
PNR_TOP_join := $(SYN_TOP_join)
PNR_TOP_pwr := $(SYN_TOP_pwr)

# Reduced and submodule runs of the units above 40,000 cells. A submodule's
# ports get the chip's port budgets in place of its neighbours in the unit.
PNR_RUNS_REDUCED := sb_table meta_maint ds_count tile_hist clear_mul clear_walk axi_rd axi_wr \
  tile_group meta_tag sb_lookup sb_release enc dec ds_fwd ds_lane clear_wr tile_bank meta_miss
PNR_TOP_sb_table := cz_sb_table
PNR_PARAMS_sb_table := NumEntries 64
# At 45 percent detailed placement in CTS found no site for some of the 2,232
# hold buffers that its ports' minimum delays ask for.
PNR_UTIL_sb_table := 35
# With no margin the ready queue's register file inputs missed hold at BC by
# 6.7 ps after extraction.
PNR_HOLD_MARGIN_sb_table := 10
PNR_TOP_meta_maint := cz_meta_maint
# The walk reads the valid and dirty bits of every line, and its 2,237 ports
# need a die about twice as wide as 45 percent utilization gives.
PNR_UTIL_meta_maint := 9
# With no margin 73 paths from inputs to outputs missed hold by up to 0.7 ps
# after extraction at both corners.
PNR_HOLD_MARGIN_meta_maint := 10
# The metadata cache's miss queue with its line fills and write-backs
PNR_TOP_meta_miss := cz_meta_miss
PNR_TOP_ds_count := cz_ds_count
PNR_TOP_tile_hist := cz_tile_hist
PNR_TOP_clear_mul := cz_clear_mul
# The widths of the clear engine's instance (TileCountWidth, MulBWidth)
PNR_PARAMS_clear_mul := AWidth 27 BWidth 10 PWidth 27
PNR_TOP_clear_walk := cz_clear_walk
# The AXI manager's read and write sides, at a lower utilization for the hold
# buffers at their channel inputs
PNR_TOP_axi_rd := cz_axi_rd
PNR_TOP_axi_wr := cz_axi_wr
PNR_UTIL_axi_rd := 35
PNR_UTIL_axi_wr := 35
PNR_TOP_tile_group := cz_tile_slot_group
PNR_TOP_meta_tag := cz_meta_tag
PNR_TOP_sb_lookup := cz_sb_lookup
PNR_TOP_sb_release := cz_sb_release
# At 256 entries the entry views on the lookup's ports are 8,853 pins, and at
# 10 percent detailed routing of the wide die took more than 24 GB. At 64
# entries its 5,773 pins need a die perimeter of 554 um, which 25 percent
# utilization gives.
PNR_PARAMS_sb_lookup := NumEntries 64
PNR_UTIL_sb_lookup := 25
# The codec at the smallest block of the format (4 x 4 samples, 8 x 8 in the
# chip) with the user widths of the chip's instances. The encoder has 70,874
# cells at the chip's 32-bit samples, so it runs at 16 bits.
PNR_TOP_enc := cz_ddpcm_enc
PNR_PARAMS_enc := Side 4 Width 16 UserWidth 5
PNR_TOP_dec := cz_ddpcm_dec
PNR_PARAMS_dec := Side 4 Width 32 UserWidth 12
PNR_TOP_ds_fwd := cz_ds_fwd
# 3,895 ports would take 86 percent of the die edge at 45 percent.
PNR_UTIL_ds_fwd := 35
PNR_TOP_ds_lane := cz_ds_lane
PNR_TOP_clear_wr := cz_clear_wr
# One of the tile cache's eight banks with its five fakeram7_64x256. Its 5,217
# ports would take about 84 percent of the die edge at 45 percent, and at 35
# percent detailed placement found no site for a hold buffer on rst_ni.
PNR_TOP_tile_bank := cz_tile_bank
PNR_UTIL_tile_bank := 30
# With the platform's 2 um halo the four depth RAMs were placed in one row
# along the top edge with 4 um between them, and global routing could not
# take the edge pins' nets across them (overflow on M5 to M7 over the RAMs,
# which block M1 to M4). A 10 um halo leaves channels between and beside them.
PNR_MACRO_HALO_tile_bank := 10 10
# The write buffer's registers drive the forwarding outputs, and the tree
# reaches them over about 100 ps. Hold repair in CTS stopped at 20 percent
# (6,146 buffers) when the port clock still took its WC latency at BC.
PNR_HOLD_BUFFERS_tile_bank := 40
# With no margin one write data input missed hold at BC by 0.6 ps after
# extraction.
PNR_HOLD_MARGIN_tile_bank := 10
PNR_RUNS += $(PNR_RUNS_REDUCED)

# Core utilization in percent and the placement density margin default to
# 45 and 0.20. PNR_PARAMS_<run> sets top parameters as "name value" pairs.
# PNR_HOLD_BUFFERS_<run> raises the hold repair buffer limit, in percent of
# the instances, above the flow's 20. PNR_HOLD_MARGIN_<run> makes hold repair
# aim at a positive slack in ps, while the check stays at zero.
# PNR_MACRO_TREE_<run> gives the macros' clock pins a clock tree of their own.
# PNR_MACRO_HALO_<run> sets the macros' halo in um, x and y, in place of 2 2.
PNR_UTIL_DEFAULT := 45
PNR_DENSITY_DEFAULT := 0.20
# At 45 percent the export unit's die edge has 3,556 pin positions for its
# 4,224 ports, so its core is made larger.
PNR_UTIL_export := 25
PNR_HOLD_BUFFERS_DEFAULT := 20
PNR_HOLD_MARGIN_DEFAULT := 0
# The job FIFO's register file pins of the packet join lose up to 15 ps of
# hold slack from the estimated wires of repair to the extracted ones.
PNR_HOLD_MARGIN_join := 20
# At 45 percent global routing failed with congestion after 1,329 hold
# buffers.
PNR_UTIL_join := 35
# With no margin the depth stage's counters missed hold at BC by 2.4 ps at
# the register that then defined the port clock, whose paths from the other
# registers carried the port clock's uncertainty.
PNR_HOLD_MARGIN_ds_count := 10
# The layer walk's outputs missed hold at BC by up to 4.9 ps after extraction
# with no margin.
PNR_HOLD_MARGIN_clear_walk := 20
# The release datapath's 20 register files sit along the die edge, and as
# plain sinks their clock pins were reached up to 320 ps after the latest
# register at BC, so they get a tree of their own. Its second run then lost
# 21.4 ps of hold at register file inputs from CTS to global routing.
PNR_MACRO_TREE_sb_release := 1
PNR_HOLD_MARGIN_sb_release := 30
# With no margin the export unit missed hold at WC by 20.7 ps at 98
# endpoints after extraction, where global routing had left +0.2 ps.
PNR_HOLD_MARGIN_export := 20
# Hold repair also fixes removal at the asynchronous reset pins. With no
# margin the AXI read side and the HiZ tester missed removal at WC by 2.8 and
# 3.3 ps at two reset pins each after extraction.
PNR_HOLD_MARGIN_axi_rd := 20
PNR_HOLD_MARGIN_hiz := 20
# The tag pipeline's earlier layout missed hold at BC by 0.9 ps at two
# endpoints after extraction with no margin.
PNR_HOLD_MARGIN_meta_tag := 10
# With no margin the command front end missed hold at BC by 1.3 ps at one
# endpoint, the register that then defined the port clock, on a path from the
# decoder.
PNR_HOLD_MARGIN_cmd := 10
# With no margin the power controller missed hold at WC by 0.7 ps at one
# input after extraction.
PNR_HOLD_MARGIN_pwr := 10
PNR_TOP = $(PNR_TOP_$(RUN))
PNR_DIR = $(PNR_WORK)/$(RUN)
PNR_SDC = $(PNR_DIR)/$(PNR_TOP).sdc
PNR_BUDGET = $(PNR_DIR)/port_budget.tcl
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
	CZ_SYN_TOP=$(PNR_TOP) CZ_SYN_UNIT_SDC=$(PNR_SDC) CZ_PNR_PORT_BUDGET=$(PNR_BUDGET) \
	CZ_PNR_UTIL=$(or $(PNR_UTIL_$(RUN)),$(PNR_UTIL_DEFAULT)) \
	CZ_PNR_DENSITY=$(or $(PNR_DENSITY_$(RUN)),$(PNR_DENSITY_DEFAULT)) \
	CZ_PNR_PARAMS="$(PNR_PARAMS_$(RUN))" \
	CZ_PNR_HOLD_BUFFERS=$(or $(PNR_HOLD_BUFFERS_$(RUN)),$(PNR_HOLD_BUFFERS_DEFAULT)) \
	CZ_PNR_HOLD_MARGIN=$(or $(PNR_HOLD_MARGIN_$(RUN)),$(PNR_HOLD_MARGIN_DEFAULT)) \
	CZ_PNR_MACRO_TREE=$(PNR_MACRO_TREE_$(RUN)) \
	CZ_PNR_MACRO_HALO="$(PNR_MACRO_HALO_$(RUN))"

.PHONY: pnr pnr-one pnr-sdc pnr-check

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	@status=0; for run in $(or $(RUN),$(PNR_RUNS)); do \
	  $(MAKE) --no-print-directory pnr-one RUN=$$run || status=1; \
	done; exit $$status

# A run whose flow stops is still checked, so its table shows what is missing.
pnr-one: pnr-sdc
	@status=0; \
	$(PNR_FLOW) finish || status=1; \
	if [ -s $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.odb ]; then \
	  $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=6_corners || status=1; \
	fi; \
	$(MAKE) --no-print-directory pnr-check RUN=$(RUN) || status=1; \
	exit $$status

# The check reads the asynchronous pins of the netlist's cells from the
# liberty files that the flow read.
pnr-check:
	set -o pipefail; libs="$$($(PNR_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	$(PYTHON) syn/pnr_check.py --run $(RUN) --top $(PNR_TOP) --dir $(PNR_DIR) --liberty $$libs \
	  | tee $(PNR_DIR)/summary.txt

# The chip's false path on rst_ni is dropped, and the rule fails unless
# exactly that one line was there to drop.
# The port budgets are copied to a Tcl file, from which the layout sets the
# port delays again once the clock tree is built.
pnr-sdc:
	@test -n "$(PNR_TOP)" || { echo "unknown RUN '$(RUN)'"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@test "$$(grep -cx 'set_false_path -from \[get_ports rst_ni\]' syn/constraints.sdc)" = 1 \
	  || { echo "syn/constraints.sdc has no single false path on rst_ni to replace"; exit 1; }
	@{ sed -e 's/^current_design .*/current_design $(PNR_TOP)/' \
	    -e '/^set_false_path -from \[get_ports rst_ni\]$$/d' syn/constraints.sdc; \
	  cat syn/pnr_reset.sdc; } > $(PNR_SDC).tmp
	@cmp -s $(PNR_SDC).tmp $(PNR_SDC) && rm $(PNR_SDC).tmp || mv $(PNR_SDC).tmp $(PNR_SDC)
	@grep -hE '^set (clk_period|port_max|port_min_in|port_min_out|reset_max|reset_min) ' \
	  syn/constraints.sdc syn/pnr_reset.sdc > $(PNR_BUDGET).tmp
	@test "$$(cut -d' ' -f2 $(PNR_BUDGET).tmp | sort -u | wc -l)" = 6 -a "$$(wc -l < $(PNR_BUDGET).tmp)" = 6 \
	  || { echo "the layout SDC does not set each port budget once"; exit 1; }
	@cmp -s $(PNR_BUDGET).tmp $(PNR_BUDGET) && rm $(PNR_BUDGET).tmp || mv $(PNR_BUDGET).tmp $(PNR_BUDGET)

# GATE-LEVEL CHECKS (outside CI)
# make gate runs two checks on the chip netlist of make synth. gate-reset
# starts the netlist from X in Icarus with the platform's cell models and our
# macro models, holds rst_ni low, and fails on any unknown control output after
# the release. gate-smoke runs the top-level test GATE_TEST on a Verilator
# build of tb_top around the netlist, with the cell models that
# dv/gate/cell_models.py writes from the liberty files for the cells the
# netlist uses. gate-cells writes those models and compares each of them with
# the platform's model in Icarus (dv/gate/check_cells.py), and gate-smoke runs
# only after that comparison passed. Units named in GATE_RTL_UNITS are taken
# from the RTL in gate-smoke. Units named in GATE_STUB_UNITS are replaced in
# gate-reset by a stand-in written by dv/gate/stub_unit.py from the unit's
# netlist, whose valids, readies and strobes are low, whose idle is high and
# whose other outputs are X.
GATE_WORK := $(abspath $(BUILD)/gate)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST := $(SYN_WORK)/cz_top_chip.v
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_RTL_UNITS ?=
GATE_STUB_UNITS ?=
GATE_RTL_ORDER := cmd meta hiz tile sb ds export axi clear
GATE_RTL_FILES_cmd = $(shell grep -hv '^[-+]' rtl/cmd/cz_cmd.f)
GATE_RTL_FILES_meta = $(shell grep -hv '^[-+]' rtl/meta/cz_meta_cache.f)
GATE_RTL_FILES_hiz = $(shell grep -hv '^[-+]' rtl/hiz/cz_hiz.f)
GATE_RTL_FILES_tile = $(shell grep -hv '^[-+]' rtl/codec/cz_ddpcm.f rtl/tile/cz_tile_cache.f)
GATE_RTL_FILES_sb = $(shell grep -hv '^[-+]' rtl/sb/cz_sb.f)
GATE_RTL_FILES_ds := rtl/ds/cz_ds_lane.sv rtl/ds/cz_ds_fwd.sv rtl/ds/cz_ds_count.sv rtl/ds/cz_ds.sv
GATE_RTL_FILES_export := rtl/ds/cz_ds_export.sv
GATE_RTL_FILES_axi = $(shell grep -hv '^[-+]' rtl/axi/cz_axi_mst.f)
GATE_RTL_FILES_clear = rtl/codec/cz_ddpcm_pkg.sv rtl/tile/cz_tile_pkg.sv $(shell grep -hv '^[-+]' rtl/clear/cz_clear.f)
GATE_GATE_UNITS = $(filter-out $(GATE_RTL_UNITS),$(SYN_CHIP_UNITS))
GATE_RESET_NETLIST = $(if $(GATE_STUB_UNITS),$(GATE_WORK)/cz_top_reset_part.v,$(GATE_NETLIST))
GATE_RESET_STUBS = $(foreach unit,$(GATE_STUB_UNITS),$(GATE_WORK)/stub_$(unit).v)
GATE_SMOKE_NETLIST = $(if $(GATE_RTL_UNITS),$(GATE_WORK)/cz_top_part.v,$(GATE_NETLIST))
GATE_SMOKE_RTL = $(if $(GATE_RTL_UNITS),$(shell printf '%s\n' $(shell grep -hv '^[-+]' rtl/common.f) \
	$(foreach unit,$(GATE_RTL_ORDER),$(if $(filter $(unit),$(GATE_RTL_UNITS)),$(GATE_RTL_FILES_$(unit)))) \
	| awk '!seen[$$0]++'),rtl/pkg/cz_pkg.sv)
# gate-smoke reads the netlist with every cell instance replaced by its model
# and the nets between cells folded into expressions (GATE_SMOKE_MODELLED),
# and the models as modules for the clock gates of the units taken from the RTL.
GATE_MODEL_WORK := $(GATE_WORK)/cells
GATE_MODELS := $(GATE_MODEL_WORK)/cells.v
GATE_SMOKE_MODELLED := $(GATE_WORK)/smoke_netlist.v
# The checkers bound into a unit's RTL read its struct ports and inner modules,
# which the unit's netlist does not have, so the build leaves out the files
# that bind them into the units taken as gates. The tile cache's checkers
# import its package, which only its RTL brings.
GATE_BINDS_sb := dv/formal/sb/cz_sb_check.sv
GATE_BINDS_tile := dv/formal/tile/cz_tile_slots_check.sv dv/formal/tile/cz_tile_fill_check.sv \
	dv/formal/tile/cz_tile_own_bind.sv
GATE_BINDS_axi := dv/unit/axi/cz_axi_mst_sva.sv
GATE_TB_DROP = $(foreach unit,$(GATE_GATE_UNITS),$(GATE_BINDS_$(unit)))
# Each cell with two asynchronous inputs has two processes on its state, which
# Verilator reports as MULTIDRIVEN. A unit's port that the netlist leaves open
# is reported as PINMISSING, and gate-smoke fails on it, because it means the
# netlist and the RTL read with it differ.
# The C++ is compiled after Verilator has exited, so that its memory is free,
# and in functions of at most 1,000 statements, which compile in less time and
# memory than Verilator's default.
GATE_VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-Wno-MULTIDRIVEN -Wwarn-PINMISSING --x-assign unique --x-initial unique --timescale 1ns/1ps \
	--output-split-cfuncs 1000 -DCZ_ASAP7_MACROS -DCZ_ASAP7_CELLS
GATE_BUILD_JOBS ?= 2

.PHONY: gate gate-netlist gate-reset gate-smoke-netlist gate-cells gate-smoke

gate: gate-reset gate-smoke

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "no chip netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@for unit in $(GATE_RTL_UNITS) $(GATE_STUB_UNITS); do \
	  echo " $(SYN_CHIP_UNITS) " | grep -q " $$unit " || { echo "unknown unit '$$unit'"; exit 1; }; \
	done

gate-reset: gate-netlist
	@mkdir -p $(GATE_WORK)
	$(if $(GATE_STUB_UNITS),$(PYTHON) syn/join_netlists.py --out $(GATE_WORK)/cz_top_reset_part.v \
	  $(SYN_WORK)/results/asap7/cz_top/base/1_2_yosys.v \
	  $(foreach unit,$(filter-out $(GATE_STUB_UNITS),$(SYN_CHIP_UNITS)),$(SYN_WORK)/results/asap7/$(SYN_TOP_$(unit))/base/1_2_yosys.v))
	$(foreach unit,$(GATE_STUB_UNITS),$(PYTHON) dv/gate/stub_unit.py --module $(SYN_TOP_$(unit)) \
	  --netlist $(SYN_WORK)/results/asap7/$(SYN_TOP_$(unit))/base/1_2_yosys.v --out $(GATE_WORK)/stub_$(unit).v &&) true
	/usr/bin/time -v iverilog -g2012 -o $(GATE_WORK)/reset.vvp -s tb_gate_reset rtl/pkg/cz_pkg.sv \
	  $(GATE_CELLS) $(SYN_MODELS) $(GATE_RESET_NETLIST) $(GATE_RESET_STUBS) dv/gate/tb_gate_reset.sv \
	  > $(GATE_WORK)/reset_build.log 2>&1 \
	  || { grep -vE "^\s" $(GATE_WORK)/reset_build.log | tail -20; echo "gate-reset build failed"; exit 1; }
	@grep -E "Elapsed|Maximum resident" $(GATE_WORK)/reset_build.log
	/usr/bin/time -v vvp -n $(GATE_WORK)/reset.vvp > $(GATE_WORK)/reset.log 2>&1; \
	status=$$?; grep -E "^(tb_gate_reset|GATE RESET)|Elapsed|Maximum resident" $(GATE_WORK)/reset.log; \
	[ $$status = 0 ] && grep -q "^GATE RESET PASSED" $(GATE_WORK)/reset.log \
	  || { echo "gate-reset FAILED, see $(GATE_WORK)/reset.log"; exit 1; }
	@echo "gate-reset: passed on $(if $(GATE_STUB_UNITS),the netlist with stand-ins for $(GATE_STUB_UNITS),the chip netlist)"

gate-smoke-netlist: gate-netlist
	@mkdir -p $(GATE_WORK)
	$(if $(GATE_RTL_UNITS),$(PYTHON) syn/join_netlists.py --out $(GATE_WORK)/cz_top_part.v \
	  $(SYN_WORK)/results/asap7/cz_top/base/1_2_yosys.v \
	  $(foreach unit,$(GATE_GATE_UNITS),$(SYN_WORK)/results/asap7/$(SYN_TOP_$(unit))/base/1_2_yosys.v))

gate-cells: gate-smoke-netlist
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	@mkdir -p $(GATE_MODEL_WORK)
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(GATE_MODEL_WORK)/flow -s print-LIB_FILES | sed 's/^LIB_FILES://' | tr ' ' '\n' \
	  | grep 'asap7sc7p5t_' > $(GATE_MODEL_WORK)/libs.txt
	$(PYTHON) dv/gate/cell_models.py --lib $$(cat $(GATE_MODEL_WORK)/libs.txt) \
	  --netlist $(GATE_SMOKE_NETLIST) $(GATE_SMOKE_RTL) --out $(GATE_MODELS) \
	  --list $(GATE_MODEL_WORK)/cells.txt --check-out $(GATE_MODEL_WORK)/cells_check.v \
	  --rewrite $(GATE_SMOKE_NETLIST) $(GATE_SMOKE_MODELLED)
	$(PYTHON) dv/gate/check_cells.py --list $(GATE_MODEL_WORK)/cells.txt \
	  --models $(GATE_MODEL_WORK)/cells_check.v --work $(GATE_MODEL_WORK) \
	  $(filter-out %/empty.v,$(GATE_CELLS)) > $(GATE_MODEL_WORK)/check.txt \
	  || { cat $(GATE_MODEL_WORK)/check.txt; echo "gate-cells FAILED"; exit 1; }
	@tail -1 $(GATE_MODEL_WORK)/check.txt

gate-smoke: gate-cells
	@mkdir -p $(GATE_WORK)/smoke
	@for file in $(GATE_TB_DROP); do \
	  grep -qxF $$file dv/tb/tb.f || { echo "$$file is not in dv/tb/tb.f"; exit 1; }; \
	done
	awk -v drop="$(GATE_TB_DROP)" 'BEGIN { split(drop, files, " "); for (i in files) skip[files[i]] = 1 } \
	  !($$0 in skip)' dv/tb/tb.f > $(GATE_WORK)/smoke/tb.f
	/usr/bin/time -v $(VERILATOR) $(GATE_VERILATOR_FLAGS) -Mdir $(GATE_WORK)/smoke --top-module tb_top \
	  -Irtl/common -Irtl/pkg -Idv/tb -Idv/tests -Idv/model $(GATE_MODELS) $(SYN_MODELS) \
	  $(GATE_SMOKE_MODELLED) $(GATE_SMOKE_RTL) -f $(GATE_WORK)/smoke/tb.f > $(GATE_WORK)/smoke_build.log 2>&1 \
	  || { grep -E "%Error|Command terminated" $(GATE_WORK)/smoke_build.log | head -20; echo "gate-smoke build failed"; exit 1; }
	@grep -E "Verilator: Walltime|Elapsed|Maximum resident" $(GATE_WORK)/smoke_build.log
	@! grep -A2 "%Warning-PINMISSING: $(GATE_SMOKE_MODELLED)" $(GATE_WORK)/smoke_build.log \
	  || { echo "gate-smoke: the netlist leaves unit ports open"; exit 1; }
	/usr/bin/time -v $(MAKE) -C $(GATE_WORK)/smoke -f Vtb_top.mk -j $(GATE_BUILD_JOBS) OPT_FAST=-O1 \
	  OPT_SLOW=-O0 Vtb_top > $(GATE_WORK)/smoke_compile.log 2>&1 \
	  || { grep -E "error|Command terminated" $(GATE_WORK)/smoke_compile.log | head -20; echo "gate-smoke compile failed"; exit 1; }
	@grep -E "Elapsed|Maximum resident" $(GATE_WORK)/smoke_compile.log
	$(GATE_WORK)/smoke/Vtb_top +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 > $(GATE_WORK)/smoke.log 2>&1; \
	status=$$?; grep -E "^TEST" $(GATE_WORK)/smoke.log; \
	[ $$status = 0 ] && grep -q "^TEST PASSED" $(GATE_WORK)/smoke.log \
	  && ! grep -qE "$(SIM_FAIL_PATTERN)" $(GATE_WORK)/smoke.log \
	  || { echo "gate-smoke $(GATE_TEST) FAILED, see $(GATE_WORK)/smoke.log"; exit 1; }
	@echo "gate-smoke: $(GATE_TEST) passed on $(if $(GATE_RTL_UNITS),the netlist with $(GATE_RTL_UNITS) from RTL,the chip netlist)"

# PERFORMANCE (outside CI)
# make perf runs the scene of the traffic target at 1,920 x 1,920
# (PERF_SCENE=full), its 512 x 512 window (PERF_SCENE=window), or scene_1024
# or scene_small, on its own -O3 build, and splits the frame's AXI traffic by
# cause from the test's trace, with the floor of the same tile visits.
# PERF_ARGS adds plusargs, for example +SCENE_TILE_STRIDE=16 to check the
# image on one tile in 16.
PERF_SCENE ?= full
PERF_ARGS ?=
PERF_WORK := $(abspath $(BUILD)/perf)
PERF_BIN := $(PERF_WORK)/tb/Vtb_top
PERF_LOG := $(PERF_WORK)/scene_$(PERF_SCENE).log
PERF_TRACE := $(PERF_WORK)/scene_$(PERF_SCENE).trace
PERF_SIZE_full := 1920
PERF_SIZE_window := 512
PERF_SIZE_1024 := 1024
PERF_SIZE_small := 256
PERF_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -O3 --build-jobs 2 -CFLAGS -O2

PERF_SOURCES := $(shell find rtl dv/tb dv/tests dv/model \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \))

.PHONY: perf perf-build

perf-build: $(PERF_BIN)

$(PERF_BIN): $(PERF_SOURCES)
	@mkdir -p $(PERF_WORK)/tb
	$(VERILATOR) $(PERF_VERILATOR_FLAGS) -Mdir $(PERF_WORK)/tb --top-module tb_top \
	  -Idv/tb -Idv/tests -Idv/model -f $(TOP_F) -f dv/tb/tb.f > $(PERF_WORK)/build.log 2>&1 \
	  || { grep -E '%Error' $(PERF_WORK)/build.log | head -20; echo "perf build failed"; exit 1; }

perf: perf-build
	@test -n "$(PERF_SIZE_$(PERF_SCENE))" || { echo "unknown PERF_SCENE '$(PERF_SCENE)'"; exit 1; }
	@echo "scene_$(PERF_SCENE): log in $(PERF_LOG)"
	@start=$$(date +%s); \
	/usr/bin/time -v $(PERF_BIN) +TEST=scene_$(PERF_SCENE) +SEED=1 +verilator+seed+1 \
	  +verilator+rand+reset+2 +SCENE_TRACE=$(PERF_TRACE) $(PERF_ARGS) > $(PERF_LOG) 2>&1; \
	status=$$?; \
	echo "scene_$(PERF_SCENE) ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	grep -E "^METRIC|^scene_|Maximum resident" $(PERF_LOG); \
	grep -q "^TEST PASSED" $(PERF_LOG) && [ $$status = 0 ] \
	  && ! grep -qE "$(SIM_FAIL_PATTERN)" $(PERF_LOG) \
	  || { echo "scene_$(PERF_SCENE) FAILED, see $(PERF_LOG)"; exit 1; }
	set -o pipefail; $(PYTHON) scripts/perf_traffic.py $(PERF_TRACE) --log $(PERF_LOG) \
	  --width $(PERF_SIZE_$(PERF_SCENE)) --height $(PERF_SIZE_$(PERF_SCENE)) \
	  | tee $(PERF_WORK)/scene_$(PERF_SCENE)_traffic.txt

# POWER (outside CI)
# make power runs scene_window on a build that writes SAIF, then reports the
# power of every unit with OpenSTA at the slow corner, on the netlists of make
# synth UNIT=<unit>. A unit's netlist is read from POWER_SYN_BUILD_<unit> when
# that is set, else from POWER_SYN_BUILD. The figure is printed, not gated, and
# the run fails when a unit has less than POWER_MIN_SHARE percent of its
# sequential outputs annotated from the SAIF.
POWER_WORK := $(abspath $(BUILD)/power)
POWER_SYN_BUILD ?= $(BUILD)
POWER_SCENE := scene_window
POWER_SAIF := $(POWER_WORK)/$(POWER_SCENE).saif
POWER_UNITS ?= cmd meta hiz tile join ds export sb clear axi pwr
POWER_MIN_SHARE ?= 90
SYN_INST_join := u_pkt_join
SYN_INST_pwr := u_pwr
# Arrays deeper than 32 words are not traced by default
POWER_VERILATOR_FLAGS := $(PERF_VERILATOR_FLAGS) --trace-saif --trace-underscore \
	--trace-max-array 100000 --trace-max-width 100000
POWER_BIN := $(POWER_WORK)/tb/Vtb_top
POWER_LOG := $(POWER_WORK)/$(POWER_SCENE).log
POWER_SYN_WORK = $(abspath $(or $(POWER_SYN_BUILD_$(1)),$(POWER_SYN_BUILD))/syn)

.PHONY: power power-build

power-build: $(POWER_BIN)

$(POWER_BIN): $(PERF_SOURCES)
	@mkdir -p $(POWER_WORK)/tb
	$(VERILATOR) $(POWER_VERILATOR_FLAGS) -Mdir $(POWER_WORK)/tb --top-module tb_top \
	  -Idv/tb -Idv/tests -Idv/model -f $(TOP_F) -f dv/tb/tb.f > $(POWER_WORK)/build.log 2>&1 \
	  || { grep -E '%Error' $(POWER_WORK)/build.log | head -20; echo "power build failed"; exit 1; }

$(POWER_SAIF): $(POWER_BIN)
	rm -f $@
	$(POWER_BIN) +TEST=$(POWER_SCENE) +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  +SCENE_SAIF=$@ > $(POWER_LOG) 2>&1 \
	  && grep -q "^TEST PASSED" $(POWER_LOG) \
	  && ! grep -qE "$(SIM_FAIL_PATTERN)" $(POWER_LOG) \
	  || { rm -f $@; echo "$(POWER_SCENE) activity run FAILED, see $(POWER_LOG)"; exit 1; }
	@test -s $@ || { echo "no SAIF written"; exit 1; }

power: $(POWER_SAIF)
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(SYN_WORK) -s print-LIB_FILES | sed 's/^LIB_FILES://' > $(POWER_WORK)/libs.txt
	set -o pipefail; $(PYTHON) scripts/power_units.py --saif $(POWER_SAIF) --design-scope tb_top/dut \
	  --libs $(POWER_WORK)/libs.txt --work $(POWER_WORK) --jobs 2 --min-share $(POWER_MIN_SHARE) \
	  --units $(foreach u,$(POWER_UNITS),$(u):$(SYN_TOP_$(u)):$(SYN_INST_$(u)):$(call POWER_SYN_WORK,$(u))) \
	  | tee $(POWER_WORK)/power.txt
