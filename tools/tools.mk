# Tool commands for the Makefile

# Simulator (Poppy)
# zlib comes in as a shared library because the simulator links no -l options.
ZLIB_SO := $(shell $(CC) -print-file-name=libz.so)

# Random start state of every adapter instance, drawn from the test seed
POPPY_START_random = --two-state=random:$(2) --two-state-module $(TOP)
POPPY_START_x =

ifeq ($(filter $(SIM_START),random x),)
$(error SIM_START must be random or x, not '$(SIM_START)')
endif

define sim_build
	@test -f "$(ZLIB_SO)" || { echo "sim: libz.so not found, install zlib1g-dev"; exit 1; }
	poppy elab -f $(TB_LIST) $(DPI_SRCS) --top $(TB_TOP)
endef

sim_run = poppy sim -f $(TB_LIST) $(DPI_SRCS) --top $(TB_TOP) -sv_lib $(basename $(ZLIB_SO)) \
	--seed $(2) $(POPPY_START_$(SIM_START)) +test=$(1) +seed=$(2)

sim_unit = poppy sim -f $(1) --top $(2) --seed $(3) +seed=$(3)

# Elaboration checks (gatesyn)
# The lint run refuses latches, loops, undriven and multiply driven nets,
# asynchronous resets, falling edges and three-state logic. Its list of start
# values must be empty because the flow drops them without a warning. The
# second run stops after word-level optimisation, where a memory of over
# 4,096 bits that is not a macro stops synthesis. Both read the simulation
# model of the RAM macro only for its ports and keep the macro a black box.
define elab_run
	@echo "elab: design rules on $(TOP)"
	gatesyn lint --top $(TOP) --rules chip --no-latches --no-async --rising-only --no-three-state --portable \
	  --ours $(MACRO_MODEL) --blackbox fakeram7_64x256 --lists $(ELAB_DIR)/lint_ -f $(RTL_LIST)
	@echo "elab: registers with start values"
	@test -f $(ELAB_DIR)/lint_init.txt || { echo "elab: list of start values missing"; exit 1; }
	@if test -s $(ELAB_DIR)/lint_init.txt; then cat $(ELAB_DIR)/lint_init.txt; echo "elab: start values found"; exit 1; fi
	@echo "elab: memories built from registers"
	gatesyn --top $(TOP) --blackbox fakeram7_64x256 --stop-after wopt -f $(RTL_LIST) $(MACRO_MODEL)
	@echo "elab: passed"
endef
