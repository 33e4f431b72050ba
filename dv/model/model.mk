# Ningbo-GFB model build
#
# Include from the top Makefile, or run from the repository root:
#   make -f dv/model/model.mk model-check

MODEL_DIR := dv/model
MODEL_BUILD_DIR ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -std=c99 -Wall -Wextra -Werror
MODEL_SOURCES := $(MODEL_DIR)/ngb_model.c
MODEL_HEADERS := $(MODEL_DIR)/ngb_model.h

MODEL_CLI := $(MODEL_BUILD_DIR)/ngb_model
MODEL_LIBRARY := $(MODEL_BUILD_DIR)/libngb_model.so
MODEL_TEST := $(MODEL_BUILD_DIR)/test_model

.PHONY: model model-test model-dpi-test model-python-test model-smoke model-check

model: $(MODEL_CLI) $(MODEL_LIBRARY)

$(MODEL_CLI): $(MODEL_DIR)/ngb_model_cli.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/ngb_model_cli.c $(MODEL_SOURCES)

$(MODEL_LIBRARY): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_SOURCES)

$(MODEL_TEST): $(MODEL_DIR)/test/test_model.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/test/test_model.c $(MODEL_SOURCES)

# Run the C self tests
model-test: $(MODEL_TEST)
	$(MODEL_TEST)

# Build and run the DPI-C testbench in Verilator
model-dpi-test:
	MODEL_BUILD_DIR=$(MODEL_BUILD_DIR) $(MODEL_DIR)/test/run_dpi_test.sh

# Check the Python binding against NumPy, a second transcription and the kernel generator
model-python-test: $(MODEL_LIBRARY)
	MODEL_BUILD_DIR=$(MODEL_BUILD_DIR) python3 $(MODEL_DIR)/test/test_binding.py

# Run the command line model over every case
model-smoke: $(MODEL_CLI)
	MODEL_BUILD_DIR=$(MODEL_BUILD_DIR) $(MODEL_DIR)/test/run_smoke.sh

# Run every model check and count the results
model-check:
	@passed=0; failed=0; \
	for target in model-test model-dpi-test model-python-test model-smoke; do \
	  echo "model-check: $$target"; \
	  if $(MAKE) --no-print-directory -f $(MODEL_DIR)/model.mk MODEL_BUILD_DIR=$(MODEL_BUILD_DIR) $$target; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "model-check: $$target FAIL"; fi; \
	done; \
	echo "model-check: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
