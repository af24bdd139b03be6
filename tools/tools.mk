# Site tool commands used by the Makefile

# simulator: compile and run in one call
SIM ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module erm_top

# simulator: compile and elaborate only, to tell a build error from a failing test
SIM_BUILD_CHECK ?= $(SIM) --lint-only

# synthesis front end as design lint
ELAB_LINT ?= gatesyn lint --rules chip --no-latches
