# Erromango allreduce engine: lint, elaboration check and tests

include tools/tools.mk
include syn/asap7.mk

BUILDS := hpc ai
BUILD_DIR := build
PYTHON ?= python3
VENV := $(BUILD_DIR)/venv

.PHONY: all lint elab test perf model mutants coverage functional regress formal clean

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
	$(PYTHON) dv/scripts/run_tests.py --sim "$(SIM)" --one-thread "$(SIM_ONE_THREAD)" \
	  --short-run="$(SIM_SHORT_RUN)" --build $(BUILD_DIR)/test \
	  $(if $(JOBS_TEST),--jobs $(JOBS_TEST)) $(if $(ONLY),--only '$(ONLY)')
	$(if $(ONLY),,mkdir -p $(BUILD_DIR)/dv && cc -std=c99 -O2 -I include -I dv/model dv/model/erm_model.c \
	  dv/model/erm_model_test.c -o $(BUILD_DIR)/dv/erm_model_test -lm && $(BUILD_DIR)/dv/erm_model_test)
	$(if $(ONLY),,$(VENV)/bin/python dv/scripts/check_arith.py --build $(BUILD_DIR)/dv/model)

# bandwidth runs printed for information, outside CI
perf:
	$(PYTHON) dv/scripts/run_tests.py --sim "$(SIM)" --one-thread "$(SIM_ONE_THREAD)" \
	  --short-run="$(SIM_SHORT_RUN)" --build $(BUILD_DIR)/perf --list dv/tests/perf.txt --no-unit \
	  $(if $(ONLY),--only '$(ONLY)')

# planted faults, each in its own copy of rtl/, against the tests named in the table
MUTANT_JOBS ?= $(shell nproc)
mutants:
	$(PYTHON) dv/mutants/run.py --sim "$(SIM) $(SIM_ONE_THREAD)" --build-check "$(SIM_BUILD_CHECK)" \
	  --short-run="$(SIM_SHORT_RUN)" \
	  --build $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) $(if $(ONLY),--only '$(ONLY)')

# line and branch coverage in Verilator, of the unit tests and the top-level
# tests named in dv/coverage/tests.txt (COVERAGE_ALL=1 runs every test)
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD_DIR)/coverage $(if $(ONLY),--only '$(ONLY)') \
	  $(if $(COVERAGE_ALL),--all) $(if $(COVERAGE_JOBS),--jobs $(COVERAGE_JOBS))

# functional coverage: the bins that the top-level tests of the last make test
# hit together, read from their logs (FUNCTIONAL_RUN=1 runs the tests first)
coverage: functional
functional:
	$(PYTHON) dv/coverage/functional.py --build $(BUILD_DIR)/test \
	  $(if $(FUNCTIONAL_RUN),--sim "$(SIM)" --jobs $(JOBS)) $(if $(ONLY),--only '$(ONLY)')

# random scenarios on any number of seeds, outside CI: make regress SEEDS=100 BUILD=hpc
SEEDS ?= 100
FIRST_SEED ?= 1
BUILD ?= hpc
JOBS ?= 2
regress:
	$(PYTHON) dv/scripts/regress.py --sim "$(SIM)" --seeds $(SEEDS) --first $(FIRST_SEED) \
	  --kind $(BUILD) --jobs $(JOBS) --build $(BUILD_DIR)/regress/$(BUILD)

# proofs of the common blocks and of the engine's own units at small sizes,
# and the simulations that check the same properties
formal:
	$(PYTHON) dv/formal/sby/run.py --sim "$(SIM) $(SIM_ONE_THREAD) $(SIM_SHORT_RUN)" \
	  --build $(BUILD_DIR)/formal

# protocol models, outside CI
model:
	$(MAKE) -C dv/formal/murphi

# units of erm_top, as instance:module
UNITS := u_regs:erm_regs u_counters:erm_counters u_watchdog:erm_watchdog \
  u_sq_fetch:erm_sq_fetch u_cq_writer:erm_cq_writer u_comm_table:erm_comm_table \
  u_coll_seq:erm_coll_seq u_uxp:erm_uxp u_combine:erm_combine u_alu:erm_alu \
  u_scratch:erm_scratch u_dma:erm_dma u_pkt_tx:erm_pkt_tx u_pkt_rx:erm_pkt_rx
UNIT_MODULES := $(foreach unit,$(UNITS),$(lastword $(subst :, ,$(unit))))
# units whose RTL differs in the AI build
AI_UNIT_MODULES := erm_regs erm_alu erm_coll_seq erm_dma
SYN_DIR := $(BUILD_DIR)/syn
PNR_DIR = $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_BUILDS ?= $(if $(PNR_BUILD),$(PNR_BUILD),$(BUILDS))
SYNTH_BUILDS ?= $(BUILDS)
SYNTH_TOPS ?= erm_top $(UNIT_MODULES)

.PHONY: synth pnr pnr_build FORCE

# Full-size synthesis of each build, whole and unit by unit, outside CI. A unit
# that fails to build is reported and the others go on.
synth:
	@for b in $(SYNTH_BUILDS); do \
	  for t in $(SYNTH_TOPS); do \
	    echo "synth $$b $$t"; \
	    rm -rf $(SYN_DIR)/$$b/$$t; \
	    $(call SYNTH_RUN,$$b,$$t,$(SYN_DIR)/$$b/$$t,$$([ $$t = erm_top ] && echo $(UNITS))); \
	  done; \
	done
	@$(PYTHON) syn/report.py synth $(SYN_DIR) $(SYNTH_BUILDS) > $(SYN_DIR)/summary.rst; status=$$?; \
	  cat $(SYN_DIR)/summary.rst; exit $$status

# Layout and equivalence unit by unit, outside CI: every unit of the HPC build
# and the AI build's own units, or PNR_UNITS of PNR_BUILD. A build that fails
# is reported and the next one goes on.
pnr:
	@[ -n "$(strip $(PNR_BUILDS))" ] || { echo "no build to lay out"; exit 1; }
	@status=0; for b in $(PNR_BUILDS); do \
	  units="$(UNIT_MODULES)"; [ $$b = ai ] && units="$(AI_UNIT_MODULES)"; \
	  [ -z "$(PNR_UNITS)" ] || units="$(PNR_UNITS)"; \
	  echo "layout of the $$b build: $$units"; \
	  $(MAKE) --no-print-directory pnr_build PNR_BUILD=$$b PNR_UNITS="$$units" || status=1; \
	done; exit $$status

pnr_build: $(PNR_UNITS:%=$(PNR_DIR)/%/equivalence.txt)
	@$(PYTHON) syn/report.py pnr $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.rst; status=$$?; \
	  cat $(PNR_DIR)/summary.rst; exit $$status

# A unit whose layout stops is reported as such, and the next unit goes on.
$(PNR_DIR)/%/equivalence.txt: FORCE
	@echo "synth $(PNR_BUILD) $*"
	@rm -rf $(PNR_DIR)/$* && $(call SYNTH_RUN,$(PNR_BUILD),$*,$(PNR_DIR)/$*/syn) || true
	@echo "layout $*"
	@$(call LAYOUT_RUN,$*,$(PNR_DIR)/$*/syn/netlist.v,$(PNR_DIR)/$*) || true
	@if [ -f $(PNR_DIR)/$*/reports/asap7/$*/base/6_finish.rpt ]; then \
	  echo "equivalence $*"; \
	  $(call EQUIV_RUN,$(PNR_BUILD),$*,$(PNR_DIR)/$*) || true; \
	fi

FORCE:

# A build's whole-block netlist from make synth in the simulator, outside CI:
# the reset test on the RTL and on the netlist, then one top-level test on the
# netlist with two engines (none when GATE_TEST is empty).
GATE_BUILD ?= hpc
GATE_DIR = $(BUILD_DIR)/gate/$(GATE_BUILD)
GATE_NETLIST ?= $(SYN_DIR)/$(GATE_BUILD)/erm_top/netlist.v
GATE_TEST ?= p2_one_chunk
GATE_DEFINES = $(if $(filter ai,$(GATE_BUILD)),+define+ERM_BUILD_AI)
GATE_SOURCES = $(GATE_DEFINES) -f dv/gate/netlist.f $(GATE_NETLIST) $(ERM_CELL_MODELS)
GATE_LOGS = rtl_reset_x netlist_reset_x $(if $(GATE_TEST),netlist_$(GATE_TEST))
MODEL_SOURCES = $(shell cat dv/model/model.f) -I include -I dv/model

.PHONY: gate
gate:
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth"; exit 1; }
	@echo "reset_x rtl"; $(SIM) -f rtl/erm_$(GATE_BUILD).f dv/gate/tb_reset_x.sv --top tb_reset_x \
	  --seed 1 > $(GATE_DIR)/rtl_reset_x.log 2>&1; \
	  echo "exit $$?" >> $(GATE_DIR)/rtl_reset_x.log
	@echo "reset_x netlist"; $(SIM_NETLIST) $(GATE_SOURCES) dv/gate/tb_reset_x.sv --top tb_reset_x \
	  --seed 1 > $(GATE_DIR)/netlist_reset_x.log 2>&1; \
	  echo "exit $$?" >> $(GATE_DIR)/netlist_reset_x.log
	@if [ -n "$(GATE_TEST)" ]; then \
	  echo "$(GATE_TEST) netlist"; $(SIM_NETLIST) $(GATE_SOURCES) -f dv/tb/tb.f $(MODEL_SOURCES) \
	  $(call SIM_TOP_PARAM,N_ENGINES,2) --top tb_top --seed 1 +test=$(GATE_TEST) \
	  > $(GATE_DIR)/netlist_$(GATE_TEST).log 2>&1; \
	  echo "exit $$?" >> $(GATE_DIR)/netlist_$(GATE_TEST).log; \
	fi
	@status=0; for log in $(GATE_LOGS); do \
	  if grep -q '^TEST .* PASS' $(GATE_DIR)/$$log.log && grep -qx 'exit 0' $(GATE_DIR)/$$log.log; \
	  then echo "$$log PASS"; else echo "$$log FAIL"; status=1; fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD_DIR)
