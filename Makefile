# Ningbo-GFB build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

# Builds, each with its top module and file list rtl/TOP.f
BUILDS := ngb_top_mem ngb_top_stream
FILE_LIST_DIR := rtl

# Unit tests, one line and one folder dv/unit/NAME each
UNIT_TESTS :=
UNIT_TESTS += clock_gate
UNIT_TESTS += sram_sp
UNIT_TESTS += sram_sp_macro
UNIT_TESTS += sync
UNIT_TESTS += kbank
UNIT_TESTS += gabor
UNIT_TESTS += gabor_blend
UNIT_TESTS += gabor_waits
UNIT_TESTS += gabor_plan
UNIT_TESTS += fill_axi
UNIT_TESTS += fill_stream
UNIT_TESTS += wdma
UNIT_TESTS += fbuf
UNIT_TESTS += bmap
UNIT_TESTS += freq
UNIT_TESTS += grad
UNIT_TESTS += orient
UNIT_TESTS += segm
UNIT_TESTS += ctl
UNIT_TESTS += csr
UNIT_TESTS += thin

# Reference checks: C model self tests, Python self tests, model against Python
CHECK_TESTS := model py crosscheck thin

# Top-level tests are listed by dv/tb/run_top.sh --list, and their known
# issues, each with the message it fails with and its reason, in
# dv/tb/known_issues.txt.

# Failing checks or unit tests that stay in the suite without failing it
KNOWN_ISSUES :=

# Coverage: the builds whose RTL is measured, the minimum line and branch
# figure, the exclusions, and files reported in a group of their own while
# their design changes
COVERAGE_BUILDS := $(BUILDS)
COVERAGE_MINIMUM := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_APART := rtl/ngb_gabor*.sv rtl/ngb_fill_axi.sv
export COVERAGE_BUILDS COVERAGE_MINIMUM COVERAGE_EXCLUSIONS COVERAGE_APART

PDK_ROOT ?= /opt/pdk
export PDK_ROOT

# Share one compiler cache between the builds, the mutant copies included
CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_DIR

VERILATOR_LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
SLANG_LINT_FLAGS := -Wextra -Werror --error-limit=50

# Verible formatting, the tool's default style written out
VERIBLE_FORMAT_FLAGS := --indentation_spaces=2 --column_limit=100
FORMAT_FILES = $(wildcard rtl/*.sv syn/*.sv dv/tb/*.sv dv/unit/*/*.sv formal/*.sv)

.PHONY: help lint elab test coverage targets formal mutants synth pnr format format-check clean

help:
	@echo "Targets:"
	@echo "  lint          Verilator -Wall and slang on each build ($(BUILDS))"
	@echo "  elab          Yosys elaboration checks on each build"
	@echo "  test          reference checks, unit tests, top-level tests, targets"
	@echo "  coverage      line, branch and cover-point coverage of the last test run"
	@echo "  targets       print tests and the accuracy targets alone"
	@echo "  formal        SymbiYosys proofs and their Verilator runs"
	@echo "  mutants       run the mutant table against the unit tests"
	@echo "  synth         flow synthesis of each build, slow-corner setup check at 64 MHz"
	@echo "  synth-NAME    the same for one unit, its parts kept as modules"
	@echo "  pnr           flow layout of each unit in PNR_UNITS, or pnr-NAME for one"
	@echo "  gates         synthesize both builds and run their netlists (outside CI)"
	@echo "  unit-NAME     one unit test from dv/unit/NAME"
	@echo "  top-NAME      one top-level test"
	@echo "  format        format every SystemVerilog file with Verible"
	@echo "  format-check  list files that Verible would change"
	@echo "  clean         remove build/"
	@echo "CI runs .ci/run: make lint test elab coverage formal mutants, side by side"

# Run each linter on each build and count the results
lint:
	@passed=0; failed=0; \
	for build in $(BUILDS); do \
	  echo "lint: $$build: verilator"; \
	  if verilator $(VERILATOR_LINT_FLAGS) --top-module $$build -f $(FILE_LIST_DIR)/$$build.f; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "lint: $$build: verilator FAIL"; fi; \
	  echo "lint: $$build: slang"; \
	  if slang $(SLANG_LINT_FLAGS) --top $$build -f $(FILE_LIST_DIR)/$$build.f; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "lint: $$build: slang FAIL"; fi; \
	done; \
	echo "lint: register header"; \
	if python3 dv/py/ngb_check_header.py; then \
	  passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "lint: register header FAIL"; fi; \
	echo "lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Elaborate each build in Yosys with the synthesis views of RAMs and clock gates
elab:
	@passed=0; failed=0; \
	for build in $(BUILDS); do \
	  if python3 syn/elab.py --top $$build --file-list $(FILE_LIST_DIR)/$$build.f --build-dir build/elab; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "elab: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run the checks and unit tests side by side, then the top-level suite
test:
	@bash dv/run_tests.sh "$(CHECK_TESTS)" "$(UNIT_TESTS)" "$(KNOWN_ISSUES)"

# Judge the coverage data of make test, running a suite again if its data is stale
coverage:
	@bash dv/run_tests.sh --coverage "$(CHECK_TESTS)" "$(UNIT_TESTS)" "$(KNOWN_ISSUES)"

check-model:
	@$(MAKE) --no-print-directory -f dv/model/model.mk model-check

check-py:
	@python3 dv/py/test_ngb_py.py

check-crosscheck:
	@python3 dv/py/ngb_crosscheck.py

check-thin:
	@python3 dv/py/ngb_thin_agreement.py

# Prove the formal properties, then run their concurrent versions in Verilator,
# the second even when a proof failed
formal:
	@status=0; \
	bash formal/run_formal.sh || status=1; \
	bash formal/run_sva.sh || status=1; \
	exit $$status

# Apply every row of the mutant table to a copy and run its unit test, built
# without coverage, by default on half the cores
MUTANT_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))

mutants:
	@NGB_COVERAGE=0 python3 dv/mutants/ngb_mutants.py run --jobs $(MUTANT_JOBS)

# Synthesize each build with the OpenROAD flow scripts and time it at the slow corner
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
FLOW_CORES ?= 2
synth:
	@failed=0; \
	for build in $(BUILDS); do \
	  mkdir -p build/syn/$$build; \
	  echo "synth: $$build: flow synthesis, log in build/syn/$$build/flow.log"; \
	  if NGB_RESET_UNTIMED=1 $(FLOW_MAKE) WORK_HOME=$(CURDIR)/build/syn/$$build NGB_TOP=$$build \
	      NUM_CORES=$(FLOW_CORES) CORNERS=slow synth synth-report > build/syn/$$build/flow.log 2>&1; then \
	    python3 syn/flow_report.py synth build/syn/$$build --top $$build || failed=$$((failed + 1)); \
	  else echo "synth: $$build: flow FAILED, see build/syn/$$build/flow.log"; failed=$$((failed + 1)); fi; \
	done; \
	[ $$failed -eq 0 ]

# Synthesize one unit with its parts kept as modules and time it the same way
synth-%:
	@mkdir -p build/syn/$*
	@echo "synth: $*: flow synthesis with parts kept, log in build/syn/$*/flow.log"
	@NGB_RESET_UNTIMED=1 $(FLOW_MAKE) WORK_HOME=$(CURDIR)/build/syn/$* NGB_TOP=$* NGB_KEEP_UNITS=1 \
	  NUM_CORES=$(FLOW_CORES) CORNERS=slow synth synth-report > build/syn/$*/flow.log 2>&1 || \
	  { echo "synth: $*: flow FAILED, see build/syn/$*/flow.log"; false; }
	@python3 syn/flow_report.py synth build/syn/$* --top $*

# Lay out each unit as its own flow top, ngb_freq by its parts and ngb_gabor at
# reduced size, see syn/README.rst
PNR_UNITS := ngb_fbuf ngb_freq_sequencer ngb_freq_walk ngb_freq_peaks ngb_freq_fill
PNR_UNITS += ngb_orient ngb_grad ngb_wdma ngb_csr ngb_ctl ngb_segm ngb_kbank ngb_bmap
PNR_UNITS += ngb_fill_axi ngb_fill_stream ngb_gabor
# Drop the synthesis buffers at floorplan where they inflate the core
PNR_VARIABLES_ngb_orient := REMOVE_ABC_BUFFERS=1
PNR_VARIABLES_ngb_freq_peaks := REMOVE_ABC_BUFFERS=1
PNR_VARIABLES_ngb_freq_fill := REMOVE_ABC_BUFFERS=1
PNR_VARIABLES_ngb_wdma := REMOVE_ABC_BUFFERS=1
PNR_VARIABLES_ngb_kbank := REMOVE_ABC_BUFFERS=1
# Spread the units whose detailed route was slow or did not converge at the default density
PNR_VARIABLES_ngb_segm := NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_freq_peaks += NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_orient += NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_grad := NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_kbank += NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_gabor := NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
PNR_VARIABLES_ngb_wdma += NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.50
# Pad the fill's cells and reserve Metal2 in global route, where its detailed
# route ran out of Metal2 beside the pins. The padded cells need density 0.60.
PNR_VARIABLES_ngb_freq_fill += NGB_CORE_UTILIZATION=30 NGB_PLACE_DENSITY=0.60
PNR_VARIABLES_ngb_freq_fill += CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=2 CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1
PNR_VARIABLES_ngb_freq_fill += FASTROUTE_TCL=$(CURDIR)/syn/fill_fastroute.tcl
# Lay out the Gabor filter with 8 of the tree's 113 coefficient pairs
PNR_VARIABLES_ngb_gabor += NGB_TOP_PARAMS='TREE_PAIRS 8'
# Give the smallest unit the 100 um core that the power ring needs
PNR_VARIABLES_ngb_ctl := NGB_CORE_SIDE=150
# Place macros by script, where the flow's macro placer takes too long
PNR_VARIABLES_ngb_fbuf := MACRO_PLACEMENT_TCL=$(CURDIR)/syn/fbuf_macros.tcl
# Give the frame buffer two macro rows around one channel, with its pins at the channel ends
PNR_VARIABLES_ngb_fbuf += NGB_CORE_WIDTH=6570 NGB_CORE_HEIGHT=1150
PNR_VARIABLES_ngb_fbuf += PRE_IO_PLACEMENT_TCL=$(CURDIR)/syn/fbuf_pins.tcl IO_PLACER_H='Metal3 Metal5'
PNR_VARIABLES_ngb_fbuf += POST_MACRO_PLACE_TCL=$(CURDIR)/syn/fbuf_channel.tcl
# Put diodes on the frame buffer's long macro input nets before global route
PNR_VARIABLES_ngb_fbuf += PRE_GLOBAL_ROUTE_TCL=$(CURDIR)/syn/fbuf_diodes.tcl
# Take surplus hold delay cells off the frame buffer's critical paths after global route
PNR_VARIABLES_ngb_fbuf += POST_GLOBAL_ROUTE_TCL=$(CURDIR)/syn/fbuf_eco.tcl
PNR_VARIABLES_ngb_kbank += MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_rows.tcl
PNR_VARIABLES_ngb_bmap := MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_rows.tcl
# Keep the kernel bank's 1,400 pins off the bottom edge, where the macro row leaves a 20 um margin
PNR_VARIABLES_ngb_kbank += PLACE_PINS_ARGS='-exclude bottom:*'
pnr:
	@failed=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || failed=$$((failed + 1)); done; \
	echo "pnr: $$failed of $(words $(PNR_UNITS)) units failed"; \
	[ $$failed -eq 0 ]

pnr-%:
	@mkdir -p build/pnr/$*
	@echo "pnr: $*: flow layout, log in build/pnr/$*/flow.log"
	@$(FLOW_MAKE) WORK_HOME=$(CURDIR)/build/pnr/$* NGB_TOP=$* NUM_CORES=$(FLOW_CORES) \
	  $(PNR_VARIABLES_$*) > build/pnr/$*/flow.log 2>&1 || { echo "pnr: $*: flow FAILED"; false; }
	@python3 syn/flow_report.py pnr build/pnr/$* --top $*

# Run the print tests and their blend and quad twins, then measure the accuracy targets on their dumps
targets:
	@bash dv/tb/run_top.sh -j $$(nproc) $$(bash dv/tb/run_top.sh --list | grep '^\(quad_\)\?\(blend_\)\?print_')
	@python3 dv/py/ngb_target_suite.py

# Synthesize both builds with the flow, check reset from X, run job_64x64 on the netlist.
# GATES_FLAGS=--from-synth takes the netlists of make synth instead.
GATES_FLAGS ?=
.PHONY: gates
gates:
	@python3 dv/gates/run_gates.py $(GATES_FLAGS)

unit-%:
	@bash dv/run_unit.sh $*

top-%:
	@bash dv/tb/run_top.sh $*

format:
	verible-verilog-format --inplace $(VERIBLE_FORMAT_FLAGS) $(FORMAT_FILES)

format-check:
	@verible-verilog-format --inplace --verify $(VERIBLE_FORMAT_FLAGS) $(FORMAT_FILES)

clean:
	rm -rf build
