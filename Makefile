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

# Reference checks: C model self tests, Python self tests, model against Python
CHECK_TESTS := model py crosscheck

# Top-level tests, one line each, run by dv/tb/run_top.sh NAME
TOP_TESTS :=

# Failing tests that stay in the suite without failing it, one line each with its reason
KNOWN_ISSUES :=

PDK_ROOT ?= /opt/pdk
export PDK_ROOT

VERILATOR_LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
SLANG_LINT_FLAGS := -Wextra -Werror --error-limit=50

# Verible formatting, the tool's default style written out
VERIBLE_FORMAT_FLAGS := --indentation_spaces=2 --column_limit=100
FORMAT_FILES = $(wildcard rtl/*.sv syn/*.sv dv/tb/*.sv dv/unit/*/*.sv)

.PHONY: help lint elab test format format-check clean

help:
	@echo "Targets:"
	@echo "  lint          Verilator -Wall and slang on each build ($(BUILDS))"
	@echo "  elab          Yosys elaboration checks on each build"
	@echo "  test          unit tests, then top-level tests"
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

# Run every test, record each result, then summarize
test:
	@passed=0; failed=0; known=0; failed_names=""; \
	run() { \
	  local kind=$$1 name=$$2; \
	  if [ "$$kind" = unit ]; then bash dv/run_unit.sh "$$name"; \
	  elif [ "$$kind" = check ]; then $(MAKE) --no-print-directory check-$$name; \
	  elif [ -f dv/tb/run_top.sh ]; then bash dv/tb/run_top.sh "$$name"; \
	  else echo "top $$name: FAIL, dv/tb/run_top.sh is missing"; return 1; fi; \
	}; \
	for entry in $(CHECK_TESTS:%=check:%) $(UNIT_TESTS:%=unit:%) $(TOP_TESTS:%=top:%); do \
	  kind=$${entry%%:*}; name=$${entry#*:}; \
	  echo "test: $$kind $$name"; \
	  if run $$kind $$name; then \
	    passed=$$((passed + 1)); \
	    if [[ " $(KNOWN_ISSUES) " == *" $$name "* ]]; then echo "test: $$name passes but is listed as a known issue"; fi; \
	  elif [[ " $(KNOWN_ISSUES) " == *" $$name "* ]]; then \
	    known=$$((known + 1)); echo "test: $$name failed, listed as a known issue"; \
	  else \
	    failed=$$((failed + 1)); failed_names="$$failed_names $$name"; \
	  fi; \
	done; \
	[ -z "$$failed_names" ] || echo "test: failed:$$failed_names"; \
	[ $$known -eq 0 ] || echo "test: $$known known issues failed as listed"; \
	if [ $$((passed + failed + known)) -eq 0 ]; then echo "test: FAIL, no test is listed"; failed=1; fi; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]


check-model:
	@$(MAKE) --no-print-directory -f dv/model/model.mk model-check

check-py:
	@python3 dv/py/test_ngb_py.py

check-crosscheck:
	@python3 dv/py/ngb_crosscheck.py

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
