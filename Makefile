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

# Reference checks: C model self tests, Python self tests, model against Python
CHECK_TESTS := model py crosscheck

# Top-level tests are listed by dv/tb/run_top.sh --list, and their known
# issues, each with its reason, in dv/tb/known_issues.txt.

# Failing checks or unit tests that stay in the suite without failing it
KNOWN_ISSUES :=

PDK_ROOT ?= /opt/pdk
export PDK_ROOT

VERILATOR_LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
SLANG_LINT_FLAGS := -Wextra -Werror --error-limit=50

# Verible formatting, the tool's default style written out
VERIBLE_FORMAT_FLAGS := --indentation_spaces=2 --column_limit=100
FORMAT_FILES = $(wildcard rtl/*.sv syn/*.sv dv/tb/*.sv dv/unit/*/*.sv formal/*.sv)

.PHONY: help lint elab test targets formal mutants synth format format-check clean

help:
	@echo "Targets:"
	@echo "  lint          Verilator -Wall and slang on each build ($(BUILDS))"
	@echo "  elab          Yosys elaboration checks on each build"
	@echo "  test          reference checks, unit tests, top-level tests, targets"
	@echo "  targets       print tests and the accuracy targets alone"
	@echo "  formal        SymbiYosys proofs and their Verilator runs"
	@echo "  mutants       run the mutant table against the unit tests"
	@echo "  synth         Yosys synthesis and OpenSTA setup check at 64 MHz"
	@echo "  gates         synthesize both builds and run their netlists (outside CI)"
	@echo "  unit-NAME     one unit test from dv/unit/NAME"
	@echo "  top-NAME      one top-level test"
	@echo "  format        format every SystemVerilog file with Verible"
	@echo "  format-check  list files that Verible would change"
	@echo "  clean         remove build/"
	@echo "CI runs: make lint test elab"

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

check-model:
	@$(MAKE) --no-print-directory -f dv/model/model.mk model-check

check-py:
	@python3 dv/py/test_ngb_py.py

check-crosscheck:
	@python3 dv/py/ngb_crosscheck.py

# Prove the formal properties, then run their concurrent versions in Verilator
formal:
	@bash formal/run_formal.sh
	@bash formal/run_sva.sh

# Apply every row of the mutant table to a copy and run its unit test
mutants:
	@python3 dv/mutants/ngb_mutants.py run --jobs $$(( ($$(nproc) + 1) / 2 ))

# Synthesize for IHP SG13G2 and check setup timing at 64 MHz before placement
synth:
	@python3 syn/synth_timing.py

# Run the print tests, then measure the accuracy targets on their dumps
targets:
	@bash dv/tb/run_top.sh -j $$(nproc) $$(bash dv/tb/run_top.sh --list | grep '^print_')
	@python3 dv/py/ngb_target_suite.py

# Synthesize both builds with the flow, check reset from X, run job_64x64 on the netlist
.PHONY: gates
gates:
	@python3 dv/gates/run_gates.py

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
