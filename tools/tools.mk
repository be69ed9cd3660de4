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

# Unit testbenches in Poppy
# The rows of UNIT_LIST named by UNITS, or all of them, run with SEED or with
# their listed seeds, TEST_JOBS at a time. A row with a DPI source gets it and
# zlib. A name not in the list fails, and so does every run that
# dv/verdict.sh does not pass.
UNIT_SIM_DIR := $(BUILD)/unit-sim

unit_sim_rows = grep -v '^\#' $(UNIT_LIST) | awk -v keep="$(UNITS)" -v seed="$(SEED)" ' \
  BEGIN { n = split(keep, names, " "); for (i = 1; i <= n; i++) want[names[i]] = 1 } \
  NF >= 5 && (n == 0 || $$1 in want) { found[$$1] = 1; \
    if (seed != "") print $$1, $$2, $$3, $$4, seed; else for (i = 5; i <= NF; i++) print $$1, $$2, $$3, $$4, $$i } \
  END { for (name in want) if (!(name in found)) print name, "-", "-", "-", "none" }'

unit_sim_one = name=$$1 top=$$2 list=$$3 dpi=$$4 seed=$$5; \
  if test "$$top" = -; then echo "FAIL unit-$$name: not in $(UNIT_LIST)" | tee $(UNIT_SIM_DIR)/unit-$$name.none.result; exit 0; fi; \
  extra=""; test "$$dpi" = - || extra="$$dpi -sv_lib $(basename $(ZLIB_SO))"; \
  dv/verdict.sh $(UNIT_SIM_DIR)/unit-$$name.$$seed.result "unit-$$name $$seed" $(TEST_TIMEOUT) $$list \
    $(UNIT_SIM_DIR)/unit-$$name.$$seed.log poppy sim -f $$list $$extra --top $$top --seed $$seed +seed=$$seed || true

define unit_sim_run
	@test -f $(UNIT_LIST) || { echo "unit-sim: $(UNIT_LIST) missing"; exit 1; }
	@test -f "$(ZLIB_SO)" || { echo "unit-sim: libz.so not found, install zlib1g-dev"; exit 1; }
	@rm -rf $(UNIT_SIM_DIR) && mkdir -p $(UNIT_SIM_DIR)
	@echo "unit-sim: unit testbenches of $(UNIT_LIST)$(if $(UNITS),: $(UNITS)) in Poppy, logs in $(UNIT_SIM_DIR)"
	@$(unit_sim_rows) | xargs -P $(TEST_JOBS) -L 1 sh -c '$(unit_sim_one)' _
	@runs=$$($(unit_sim_rows) | wc -l); \
	  results=$$(ls $(UNIT_SIM_DIR) | grep -c '\.result$$'); \
	  passed=$$(cat $(UNIT_SIM_DIR)/*.result /dev/null | grep -c '^PASS'); \
	  echo "unit-sim: $$passed of $$runs runs passed"; \
	  test $$runs -gt 0 && test $$results -eq $$runs && test $$passed -eq $$runs
endef

# Elaboration checks (gatesyn)
# The lint run refuses latches, loops, undriven and multiply driven nets,
# asynchronous resets, falling edges and three-state logic. Its list of start
# values must be empty because the flow drops them without a warning. The
# second run stops after word-level optimisation, where a memory of over
# 4,096 bits that is not a macro stops synthesis. Both read the simulation
# model of the RAM macro only for its ports and keep the macro a black box.
define elab_run
	@echo "elab: design rules on $(TOP), MODULES=$(1)"
	gatesyn lint --top $(TOP) -G MODULES=$(1) --rules chip --no-latches --no-async --rising-only --no-three-state --portable \
	  --ours $(MACRO_MODEL) --blackbox fakeram7_64x256 --lists $(2)/lint_ -f $(RTL_LIST)
	@echo "elab: registers with start values, MODULES=$(1)"
	@test -f $(2)/lint_init.txt || { echo "elab: list of start values missing"; exit 1; }
	@if test -s $(2)/lint_init.txt; then cat $(2)/lint_init.txt; echo "elab: start values found"; exit 1; fi
	@echo "elab: memories built from registers, MODULES=$(1)"
	gatesyn --top $(TOP) -G MODULES=$(1) --blackbox fakeram7_64x256 --stop-after wopt -f $(RTL_LIST) $(MACRO_MODEL)
	@echo "elab: passed, MODULES=$(1)"
endef

# Synthesis and timing (gatesyn)
# tools/synth.tcl builds the netlist with same-polarity registers, writes the
# reports and a summary. The recipe reads that summary and the layout
# estimate of note FLOW-040 from the log. It fails on a missing or unreadable
# line, on negative setup slack in either timing, and on any latch. Slack of
# the netlist is timed with an ideal clock and fan-out wires before repair,
# and FLOW-040 adds gatesyn's estimate of wires, clock tree and port buffers.
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "synth: $$lib missing"; exit 1; }; done
	@echo "synth: $(SYNTH_TOP) ($(SYNTH_SCOPE)) at the ASAP7 slow corner, log in $(SYNTH_DIR)/synth.log"
	@{ gatesyn tools/synth.tcl $(SYNTH_TOP) $(RTL_LIST) $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_SCOPE) \
	  $(SYNTH_THREADS) '$(SYNTH_DONT_USE)' $(MODULES) $(SYNTH_LIBS); echo $$? > $(SYNTH_DIR)/exit_code; } 2>&1 \
	  | tee $(SYNTH_DIR)/synth.log | grep -E '^(synth:|ERROR|Warning)' || true
	@code=$$(cat $(SYNTH_DIR)/exit_code); test "$$code" = 0 || { echo "synth: gatesyn ended with exit code $$code"; exit 1; }
	@test -f $(SYNTH_DIR)/summary.txt || { echo "synth: summary missing"; exit 1; }
	@awk '$(synth_judge)' $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/summary.txt
endef

# The judge reads the log first, then the summary, and prints the verdict.
# Its exit code is that of the target.
synth_judge = \
  FNR == 1 { part++ } \
  part == 1 && /\[FLOW-040\]/ { \
    line = $$0; notes++; \
    sign = (line ~ / met with [0-9.]+ ps to spare/) ? 1 : (line ~ / missed by [0-9.]+ ps/) ? -1 : 0; \
    sub(/.* (met with|missed by) /, "", line); sub(/ ps.*/, "", line); \
    if (sign == 0 || line !~ /^[0-9.]+$$/) bad = bad " FLOW-040"; else estimate = sign * line; \
    next } \
  part == 1 { next } \
  $$1 == "latch" && NF == 2 { names = names "    latch " $$2 "\n"; next } \
  $$1 == "path" && NF == 5 && $$2 ~ /^-?[0-9.]+$$/ && $$3 ~ /^[0-9]+$$/ { \
    paths = paths sprintf("    %9.1f  %5d  %s -> %s\n", $$2, $$3, $$4, $$5); count++; next } \
  $$1 == "end" && NF == 1 { value["end"] = 1; next } \
  NF == 2 && $$1 ~ /^(top|scope)$$/ { value[$$1] = $$2; next } \
  NF == 2 && $$1 ~ /^(period|cells|registers|area|worst_slack|total_negative_slack|latches)$$/ && $$2 ~ /^-?[0-9.]+$$/ { \
    value[$$1] = $$2; next } \
  { bad = bad " [" $$0 "]" } \
  END { \
    split("top scope period cells registers area worst_slack total_negative_slack latches end", keys, " "); \
    for (k in keys) if (!(keys[k] in value)) bad = bad " " keys[k]; \
    if (notes != 1) bad = bad " FLOW-040"; \
    if (count == 0) bad = bad " paths"; \
    if (bad != "") { print "synth: FAIL, missing or unreadable in the reports:" bad; exit 1 } \
    printf "synth: %s (%s), clock period %s ps\n", value["top"], value["scope"], value["period"]; \
    printf "  cells                     %d, of which %d registers\n", value["cells"], value["registers"]; \
    printf "  area                      %.1f um2\n", value["area"]; \
    printf "  worst setup slack         %.1f ps (netlist, ideal clock)\n", value["worst_slack"]; \
    printf "  total negative slack      %.1f ps\n", value["total_negative_slack"]; \
    printf "  layout estimate slack     %d ps (FLOW-040)\n", estimate; \
    printf "  latches                   %d\n%s", value["latches"], names; \
    printf "  worst paths (slack, endpoints, start -> end):\n%s", paths; \
    fail = ""; \
    if (value["worst_slack"] < 0 || estimate < 0) fail = fail " negative setup slack;"; \
    if (value["latches"] > 0) fail = fail " latches;"; \
    if (fail != "") { print "synth: FAIL," fail; exit 1 } \
    print "synth: PASS, no negative setup slack and no latch" }

# Layout unit by unit (gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck)
# tools/pnr.py synthesizes each unit with its inner stages, runs the flow
# with laypnr in place of openroad, reads the flow's reports and proves the
# routed netlist against the RTL, for PNR_JOBS units at a time. A unit over
# PNR_MAX_CELLS is synthesized again with its units as gatesyn black boxes,
# fails if it keeps logic of its own, and is replaced by those units. The
# table gives each unit's clock latency, and the spread across units follows.
define pnr_run
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for tool in gatesyn laypnr eqcheck python3; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool not found"; exit 1; }; done
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "pnr: $$lib missing"; exit 1; }; done
	@mkdir -p $(PNR_DIR)
	@python3 tools/pnr.py --list $(RTL_LIST) --top $(TOP) --sdc $(SYNTH_SDC) --config $(PNR_CONFIG) \
	  --out $(PNR_DIR) --cores $(PNR_CORES) --jobs $(PNR_JOBS) --memory $(PNR_MEMORY) \
	  --max-cells $(PNR_MAX_CELLS) --timeout $(PNR_TIMEOUT) --modules $(MODULES) \
	  --dont-use '$(SYNTH_DONT_USE)' --macro fakeram7_64x256 --macro-model $(MACRO_MODEL) $(addprefix --lib ,$(SYNTH_LIBS)) $(PNR_UNITS)
endef

# Gate-level test of the whole netlist (Poppy)
# The netlist of make synth runs from X in four states with the platform's
# cell models, without their specify blocks. The bound checker of
# GATE_CHECKER fails the run on an unknown control output out of reset and
# prints one line for each adapter that it checked.
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The testbench list of the size with its nested lists read in place, less
# the RTL list and the checkers, whose modules the flat netlist lacks. The
# list gets TB_GATE, so the testbench leaves out the MODULES override that
# the netlist cannot take.
gate_list = \
  function take(file,  line, words) { \
    if ((getline line < file) < 0) { print "gate: " file " missing" > "/dev/stderr"; exit 1 } \
    do { split(line, words, " "); \
      if (words[1] == "-f") { if (words[2] != "$(RTL_LIST)") take(words[2]) } \
      else if (line !~ /^dv\/checkers\//) print line \
    } while ((getline line < file) > 0); \
    close(file) } \
  BEGIN { take(ARGV[1]); exit }

define gate_run
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f "$(ZLIB_SO)" || { echo "gate: libz.so not found, install zlib1g-dev"; exit 1; }
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	@if test ! -f $(GATE_NETLIST) || test -n "$$(find $(RTL_SOURCES) -newer $(GATE_NETLIST))"; then \
	  echo "gate: synthesizing $(TOP) on $(PNR_CORES) threads"; \
	  $(MAKE) --no-print-directory synth UNIT= SYNTH_THREADS=$(PNR_CORES) > $(GATE_DIR)/synth.out 2>&1; \
	  grep '^synth: \(PASS\|FAIL\)' $(GATE_DIR)/synth.out || true; \
	fi
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) missing"; exit 1; }
	@echo "+define+TB_GATE" > $(GATE_DIR)/gate.f
	@awk '$(gate_list)' $(TB_LIST) >> $(GATE_DIR)/gate.f
	@for file in $(GATE_NETLIST) $(GATE_CELLS) $(GATE_CHECKER); do echo $$file >> $(GATE_DIR)/gate.f; done
	@touch $(GATE_DIR)/built
	@echo "gate: $(GATE_TEST) seed $(GATE_SEED) on the netlist of $(TOP) at MODULES=$(MODULES), from X, log in $(GATE_DIR)/run.log"
	@dv/verdict.sh $(GATE_DIR)/result "gate $(GATE_TEST) $(GATE_SEED)" $(GATE_TIMEOUT) $(GATE_DIR)/built $(GATE_DIR)/run.log \
	  poppy sim -f $(GATE_DIR)/gate.f $(DPI_SRCS) --top $(TB_TOP) -sv_lib $(basename $(ZLIB_SO)) -nospecify \
	  --threads $(PNR_CORES) --build-threads $(PNR_CORES) \
	  --seed $(GATE_SEED) +test=$(GATE_TEST) +seed=$(GATE_SEED)
	@grep -e 'netlist and testbench at' -e 'control outputs known in' $(GATE_DIR)/run.log || true
	@checked=$$(grep -c 'control outputs known in' $(GATE_DIR)/run.log); \
	  test $$checked -eq 2 || { echo "gate: FAIL, $$checked of 2 adapters checked for known control outputs"; exit 1; }
	@echo "gate: PASS, test passed and every control output known out of reset"
endef
