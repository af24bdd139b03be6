# Erromango allreduce engine: lint, elaboration check and tests

include tools/tools.mk

BUILDS := hpc ai
BUILD_DIR := build
PYTHON ?= python3
VENV := $(BUILD_DIR)/venv
MODEL_SOURCES = $(wildcard dv/model/*.c)

.PHONY: all lint elab test model clean

all: lint elab test

# Verilator and slang on each shipped build
lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  verilator --lint-only -Wall --top-module erm_top rtl/lint/waivers.vlt -f rtl/erm_$$b.f || exit 1; \
	  slang -q --top erm_top -f rtl/erm_$$b.f || exit 1; \
	done

# synthesis front end: no latch, loop, undriven or multiply driven net
elab:
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_LINT) --top erm_top -f rtl/erm_$$b.f || exit 1; \
	done

$(VENV)/stamp: dv/scripts/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/scripts/requirements.txt
	touch $@

# unit and top-level tests, then the model's arithmetic against the Python references
test: $(VENV)/stamp
	$(PYTHON) dv/scripts/run_tests.py --sim "$(SIM)" --build $(BUILD_DIR)/test --model $(MODEL_SOURCES) $(if $(ONLY),--only '$(ONLY)')

# protocol models, outside CI
model:
	$(MAKE) -C dv/formal/murphi

clean:
	rm -rf $(BUILD_DIR)
