# Site tool commands used by the Makefile

# simulator: compile and run in one call
SIM ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module erm_top

# Simulator on one thread for build and run. The test runners add it when their
# jobs already fill every core, because extra threads then cost about twice the
# processor time of a short test and gain no wall time.
SIM_ONE_THREAD ?= --threads 1 --build-threads 1

# Simulator option for a run that is over before the simulator's faster program would pay
# for its build: the run keeps to one path on one core with nothing built beside it.
# The runs long enough to repay that build are listed in dv/tests/long_runs.txt.
SIM_SHORT_RUN ?= --repeat

# simulator: a synthesized netlist on the kit's cell models, without their timing
SIM_NETLIST ?= $(SIM) -nospecify

# simulator: value of a parameter of the top, $(call SIM_TOP_PARAM,name,value)
SIM_TOP_PARAM = -G $(1)=$(2)

# simulator: compile and elaborate only, to tell a build error from a failing test
SIM_BUILD_CHECK ?= $(SIM) --lint-only

# synthesis front end as design lint
ELAB_LINT ?= gatesyn lint --rules chip --no-latches

# threads for synthesis, layout and equivalence
TOOL_THREADS ?= $(shell nproc)

# synthesis of one top: $(call SYNTH_RUN,build,top,out_dir,instance:module ..)
SYNTH_RUN = mkdir -p $(3) && SYNTH_LIBS="$(ERM_WC_LIBS) $(ERM_MACRO_LIBS)" \
  SYNTH_DONT_USE="$(ERM_DONT_USE)" SYNTH_THREADS=$(TOOL_THREADS) \
  gatesyn tools/syn.tcl $(2) rtl/erm_$(1).f syn/erm.sdc $(3) $(4) > $(3)/synth.log 2>&1

# layout in OpenROAD-flow-scripts: $(call LAYOUT_RUN,top,netlist,work_dir)
LAYOUT_RUN = rm -rf $(addprefix $(3)/,logs objects reports results) && mkdir -p $(3) && \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(1) ERM_LAYOUT_BUILD=$(PNR_BUILD) SYNTH_NETLIST_FILES=$(abspath $(2)) \
  WORK_HOME=$(abspath $(3)) \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(TOOL_THREADS) \
  POST_FLOORPLAN_TCL=$(abspath tools/align_clocks.tcl) \
  POST_FINAL_REPORT_TCL=$(abspath syn/corner_slack.tcl) > $(3)/layout.log 2>&1

# Equivalence of the routed netlist with the RTL: $(call EQUIV_RUN,build,top,work_dir).
# The checker refuses inputs in its own folder, so they sit one folder below.
# The result goes to work_dir/equivalence.txt as "equivalence EXIT_CODE".
EQUIV_DIR = $(abspath $(3))/equivalence
EQUIV_RUN = rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in && \
  cp $(3)/results/asap7/$(2)/base/6_final.v $(EQUIV_DIR)/in/net.v && \
  cp -r $(3)/syn/stages $(EQUIV_DIR)/in/stages && \
  gatesyn ref --top $(2) $(addprefix --lib ,$(ERM_WC_LIBS) $(ERM_MACRO_LIBS)) \
    -D ERM_MACROS --ignore-assertions -f rtl/erm_$(1).f \
    -o $(EQUIV_DIR)/in/ref.v --findings $(EQUIV_DIR)/in/ref.findings > $(EQUIV_DIR)/ref.log 2>&1 && \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$(2)'" \
    "verilog_design2_top: '$(2)'" \
    "liberty_files:" $(foreach lib,$(ERM_WC_LIBS) $(ERM_MACRO_LIBS),"  - '$(lib)'") \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    "hints: ['in/stages']" \
    "threads: $(TOOL_THREADS)" \
    "budget_wall_s: 3600" > $(EQUIV_DIR)/job.yaml && \
  (cd $(EQUIV_DIR) && eqcheck --config job.yaml > check.log 2>&1; \
    echo "equivalence $$?" > $(abspath $(3))/equivalence.txt)
