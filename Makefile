# Larkspur-D2D build

BUILD       ?= build
TOP         := lk_adapter
RTL_LIST    := rtl/lk_adapter.f
LINT_WAIVER := rtl/lint.vlt
RTL_SOURCES  = $(shell grep -v '^+' $(RTL_LIST))
MACRO_MODEL := dv/models/fakeram7_64x256.v
TB_TOP      := tb_top
DPI_LIST    := dv/dpi.list
UNIT_LIST   := dv/unit/list.txt

# Build size: MODULES=1 is the one-module adapter, MODULES=2 the two-module one.
# Each size has its own testbench list, test list, known failures and builds.
MODULES     ?= 1
ifeq ($(filter $(MODULES),1 2),)
$(error MODULES must be 1 or 2, not '$(MODULES)')
endif
SIZE_TAG    := $(if $(filter 2,$(MODULES)),-m2)
LIST_TAG    := $(if $(filter 2,$(MODULES)),_m2)
TB_LIST     := dv/tb$(LIST_TAG).f
TEST_LIST   := dv/tests/list$(LIST_TAG).txt
KNOWN_LIST  := dv/tests/known_failures$(LIST_TAG).txt
DPI_SRCS     = $(shell sed -e 's/#.*//' $(DPI_LIST) 2>/dev/null)

SIM          ?= sim
SIM_START    ?= random
TESTS        ?=
UNITS        ?=
SEED         ?=
TEST_TIMEOUT ?= 600
TEST_JOBS    ?= $(shell nproc)
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 0

ELAB_DIR := $(BUILD)/elab
SIM_DIR  := $(BUILD)/sim-$(SIM)$(SIZE_TAG)
TEST_DIR := $(BUILD)/test$(SIZE_TAG)
UNIT_DIR := $(BUILD)/test

# make test runs both sizes, unless MODULES is given on the command line
TEST_MODULES := $(if $(filter command line,$(origin MODULES)),$(MODULES),1 2)

include tools/tools.mk

ifeq ($(filter $(SIM),sim verilator),)
$(error SIM must be sim or verilator, not '$(SIM)')
endif

.PHONY: all lint test elab model mutants unit-ram unit-sim clean coverage coverage-build formal synth pnr pnr-units pnr-gate
.PHONY: sim-build test-size test-units test-runs FORCE

all: lint test elab

# Lint of both sizes
lint:
	@for size in 1 2; do \
	  echo "lint: Verilator -Wall on $(RTL_LIST), MODULES=$$size"; \
	  verilator --lint-only -Wall --top-module $(TOP) -GMODULES=$$size $(LINT_WAIVER) -f $(RTL_LIST) $(MACRO_MODEL) || exit 1; \
	  echo "lint: slang on $(RTL_LIST), MODULES=$$size"; \
	  slang -q --top $(TOP) -G MODULES=$$size -Wextra -Werror -f $(RTL_LIST) $(MACRO_MODEL) || exit 1; \
	done
	@echo "lint: Verible format of the RTL (--verify only reports, it rewrites nothing)"
	verible-verilog-format --verify --inplace $(RTL_SOURCES)
	@echo "lint: passed"

# Elaboration checks in synthesis, of both sizes
elab:
	@rm -rf $(ELAB_DIR) && mkdir -p $(ELAB_DIR)/m1 $(ELAB_DIR)/m2
	$(call elab_run,1,$(ELAB_DIR)/m1)
	$(call elab_run,2,$(ELAB_DIR)/m2)

# Testbench build, once per simulator
# Verilator compiles its C++ file by file at -O1, as dv/unit/run.sh explains.
VL_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 0 \
  --output-groups 0 -MAKEFLAGS OPT_FAST=-O1

sim-build:
	@rm -rf $(SIM_DIR) && mkdir -p $(SIM_DIR)
	@test -f $(TB_LIST) || { echo "test: $(TB_LIST) missing"; exit 1; }
	@test -f $(DPI_LIST) || { echo "test: $(DPI_LIST) missing"; exit 1; }
ifeq ($(SIM),verilator)
	verilator $(VL_FLAGS) --top-module $(TB_TOP) -f $(TB_LIST) $(DPI_SRCS) -LDFLAGS -lz -Mdir $(SIM_DIR) -o Vtb
else
	$(sim_build)
endif
	@touch $(SIM_DIR)/built

vl_run = $(SIM_DIR)/Vtb +verilator+seed+$(2) +verilator+rand+reset+2 +test=$(1) +seed=$(2)
run_cmd = $(if $(filter verilator,$(SIM)),$(call vl_run,$(1),$(2)),$(call sim_run,$(1),$(2)))

# Test selection: rows "name seed" of the list by TESTS, unit testbenches by
# UNITS, with SEED over the listed seeds, and everything when neither is set.
# A name of TESTS must be in the list of at least one size that runs.
TEST_ROWS := $(shell awk '$$1 !~ /^\#/ && NF >= 2 {print $$1 "." $$2}' $(TEST_LIST) 2>/dev/null)
ifneq ($(TESTS),)
TEST_ROWS := $(foreach row,$(TEST_ROWS),$(if $(filter $(basename $(row)),$(TESTS)),$(row)))
else ifneq ($(UNITS),)
TEST_ROWS :=
endif
ifneq ($(SEED),)
TEST_ROWS := $(sort $(addsuffix .$(SEED),$(basename $(TEST_ROWS))))
endif
TEST_LISTS   := $(foreach size,$(TEST_MODULES),dv/tests/list$(if $(filter 2,$(size)),_m2).txt)
LISTED_NAMES := $(shell cat $(TEST_LISTS) /dev/null 2>/dev/null | awk '$$1 !~ /^\#/ && NF >= 2 {print $$1}')
TEST_MISSING := $(if $(TESTS),$(filter-out $(LISTED_NAMES),$(TESTS)))
TEST_RESULTS := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_ROWS)))
UNIT_SELECTED := $(if $(TESTS),$(if $(UNITS),yes),yes)
UNIT_RUNS := $(if $(UNIT_SELECTED),$(shell awk -v keep="$(UNITS)" -v seed="$(SEED)" ' \
  BEGIN { n = split(keep, names, " "); for (i = 1; i <= n; i++) want[names[i]] = 1 } \
  $$1 !~ /^\#/ && NF >= 5 && (n == 0 || $$1 in want) { runs += (seed == "") ? NF - 4 : 1; found[$$1] = 1 } \
  END { for (name in want) if (!(name in found)) runs++; print runs + 0 }' $(UNIT_LIST) 2>/dev/null),0)

# Run every selected test of each size, then the unit testbenches
# dv/verdict.sh decides each run. A result that is missing at the end counts
# as a failure, and so does every failure not in the known list of its size.
# Each size prints its own counts, and the last line gives the sum.
test:
	@test -f $(UNIT_LIST) || { echo "test: $(UNIT_LIST) missing"; exit 1; }
	@for list in $(TEST_LISTS); do test -f $$list || { echo "test: $$list missing"; exit 1; }; done
	@rm -rf $(BUILD)/test $(BUILD)/test-m2 && mkdir -p $(UNIT_DIR)
	@for name in $(TEST_MISSING); do echo "FAIL $$name: not in $(TEST_LISTS)" | tee $(UNIT_DIR)/$$name.none.result; done
	@for size in $(TEST_MODULES); do $(MAKE) --no-print-directory test-size MODULES=$$size; done
ifneq ($(UNIT_SELECTED),)
	@$(MAKE) --no-print-directory test-units
endif
	@passed=0; failed=0; \
	for size in $(TEST_MODULES); do \
	  dir=$(BUILD)/test$$(test $$size = 2 && echo -m2); \
	  if test -f $$dir/counts; then read p f < $$dir/counts; passed=$$((passed + p)); failed=$$((failed + f)); \
	  else echo "test: no counts for MODULES=$$size"; failed=$$((failed + 1)); fi; \
	done; \
	if test -n "$(UNIT_SELECTED)"; then \
	  if test -f $(UNIT_DIR)/unit-counts; then read p f < $(UNIT_DIR)/unit-counts; passed=$$((passed + p)); failed=$$((failed + f)); \
	  else echo "test: no counts for the unit testbenches"; failed=$$((failed + 1)); fi; \
	fi; \
	missing=$$(ls $(UNIT_DIR) | grep -v '^unit-' | grep -c '\.none\.result$$'); failed=$$((failed + missing)); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Count the failed runs of the result files $(1) as known, when listed in $(2),
# or failed; a "not in the list" result is counted by make test itself
judge_failures = for row in $$(cat $(1) /dev/null 2>/dev/null | \
	  awk '$$1 == "FAIL" && $$3 != "not" {sub(":", "", $$2); sub(":", "", $$3); print $$2 "." $$3}'); do \
	  if awk '$$1 !~ /^\#/ {print $$1 "." $$2}' $(2) | grep -qx "$$row"; then \
	    echo "known failure: $$row (listed in $(2))"; known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done

# Top-level tests of one size
# The counts go to the size's folder as "passed failed" for the sum above.
test-size:
	@mkdir -p $(TEST_DIR)
ifneq ($(strip $(TEST_ROWS)),)
	@echo "test: building the testbench with MODULES=$(MODULES) (SIM=$(SIM))"
	@if $(MAKE) --no-print-directory sim-build > $(TEST_DIR)/build.log 2>&1; then \
	  echo "test: build done"; \
	else \
	  tail -n 40 $(TEST_DIR)/build.log; echo "test: build failed, see $(TEST_DIR)/build.log"; \
	fi
	@echo "test: running $(words $(TEST_ROWS)) tests with MODULES=$(MODULES), $(TEST_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) --output-sync=target test-runs || true
endif
	@expected=$(words $(TEST_ROWS)); \
	results=$$(ls $(TEST_DIR) | grep -v -e '\.none\.result$$' -e '^unit-' | grep -c '\.result$$'); \
	passed=$$(cat $(TEST_DIR)/*.result /dev/null 2>/dev/null | grep -c '^PASS'); \
	failed=0; known=0; \
	if test $$results -ne $$expected; then \
	  echo "test: $$results results for $$expected runs"; failed=$$(( expected > results ? expected - results : 1 )); fi; \
	$(call judge_failures,$$(ls $(TEST_DIR)/*.result 2>/dev/null | grep -v '/unit-'),$(KNOWN_LIST)); \
	echo "test: MODULES=$(MODULES) has $$known known failures, which do not fail the run"; \
	echo "test: MODULES=$(MODULES) gave $$passed passes and $$failed failures"; \
	echo "$$passed $$failed" > $(TEST_DIR)/counts

# Unit testbenches, each listed size
test-units:
	@echo "test: unit testbenches of $(UNIT_LIST)$(if $(UNITS),: $(UNITS))"
	@SEED="$(SEED)" dv/unit/run.sh $(UNIT_DIR) $(TEST_JOBS) $(TEST_TIMEOUT) $(UNITS)
	@expected=$(UNIT_RUNS); \
	results=$$(ls $(UNIT_DIR) | grep '^unit-' | grep -v '\.none\.result$$' | grep -c '\.result$$'); \
	passed=$$(cat $(UNIT_DIR)/unit-*.result /dev/null 2>/dev/null | grep -c '^PASS'); \
	failed=0; known=0; \
	$(call judge_failures,$$(ls $(UNIT_DIR)/unit-*.result 2>/dev/null),dv/tests/known_failures.txt); \
	if test $$results -ne $$expected; then \
	  echo "test: $$results unit results for $$expected runs"; failed=$$(( failed + (expected > results ? expected - results : 1) )); fi; \
	echo "test: unit testbenches gave $$passed passes and $$failed failures"; \
	echo "$$passed $$failed" > $(UNIT_DIR)/unit-counts

test-runs: $(TEST_RESULTS)

$(TEST_DIR)/%.result: FORCE
	@dv/verdict.sh $@ "$(basename $*) $(patsubst .%,%,$(suffix $*))" $(TEST_TIMEOUT) $(SIM_DIR)/built $(TEST_DIR)/$*.log \
	  $(call run_cmd,$(basename $*),$(patsubst .%,%,$(suffix $*))) || true

FORCE:

# RAM wrapper unit test
RAM_UNIT_SEED ?= 1
RAM_UNIT_DIR := $(BUILD)/unit-ram

ifeq ($(SIM),verilator)
ram_unit_cmd = $(RAM_UNIT_DIR)/Vtb_ram +verilator+seed+$(RAM_UNIT_SEED) +seed=$(RAM_UNIT_SEED)
RAM_UNIT_BUILT := $(RAM_UNIT_DIR)/Vtb_ram
else
RAM_UNIT_BUILT := dv/unit/ram/unit.f
ram_unit_cmd = $(call sim_unit,dv/unit/ram/unit.f,tb_ram,$(RAM_UNIT_SEED))
endif

unit-ram:
	@rm -rf $(RAM_UNIT_DIR) && mkdir -p $(RAM_UNIT_DIR)
ifeq ($(SIM),verilator)
	verilator $(VL_FLAGS) --top-module tb_ram -f dv/unit/ram/unit.f -Mdir $(RAM_UNIT_DIR) -o Vtb_ram > $(RAM_UNIT_DIR)/build.log 2>&1 || true
endif
	@dv/verdict.sh $(RAM_UNIT_DIR)/result "unit-ram $(RAM_UNIT_SEED)" $(TEST_TIMEOUT) $(RAM_UNIT_BUILT) $(RAM_UNIT_DIR)/run.log \
	  $(ram_unit_cmd); code=$$?; cat $(RAM_UNIT_DIR)/run.log; exit $$code

# Unit testbenches in the simulator, outside CI
# make test runs them in Verilator. This target runs the rows of UNITS, or
# every row, with SEED or the listed seeds, so both simulators can be compared.
unit-sim:
	$(unit_sim_run)

# Murphi models, outside CI
# MODEL_THREADS is the verifier's thread count, 0 for every core
MODELS := $(wildcard model/*.m)

model:
	@command -v rumur > /dev/null || { echo "model: rumur not found, install the Debian package rumur"; exit 1; }
	@test -n "$(MODELS)" || { echo "model: no model/*.m"; exit 1; }
	@mkdir -p $(BUILD)/model; passed=0; failed=0; \
	for file in $(MODELS); do \
	  name=$$(basename $$file .m); out=$(BUILD)/model/$$name; \
	  echo "model: $$name"; \
	  opts=$$(sed -n 's/^-- rumur options: //p' $$file); \
	  if ! rumur --threads $(MODEL_THREADS) $$opts --output $$out.c $$file > $$out.gen.log 2>&1; then \
	    echo "  FAIL: rumur refused it ($$out.gen.log)"; failed=$$((failed + 1)); continue; fi; \
	  if ! cc -std=gnu11 -O2 -mcx16 -o $$out $$out.c -lpthread > $$out.cc.log 2>&1; then \
	    echo "  FAIL: C build failed ($$out.cc.log)"; failed=$$((failed + 1)); continue; fi; \
	  timeout --kill-after=10 $(MODEL_TIMEOUT) $$out > $$out.log 2>&1; code=$$?; \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$out.log | tail -n 1); \
	  if test $$code -eq 124 || test $$code -eq 137; then \
	    echo "  FAIL: ran past $(MODEL_TIMEOUT) s"; failed=$$((failed + 1)); \
	  elif test $$code -eq 0 && grep -q 'No error found' $$out.log && test -n "$$states"; then \
	    echo "  PASS: $$states states, no error"; passed=$$((passed + 1)); \
	  else \
	    awk '/error trace for the error/ { found = 1; next } found && NF { sub(/^[ \t]+/, ""); print "  error: " $$0; exit }' $$out.log; \
	    echo "  FAIL: exit code $$code, $${states:-unknown} states ($$out.log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Planted faults of dv/mutants/table.rst, each in a copy of the tree
# MUTANT_UNITS=listed runs the units of dv/mutants/units.txt, as CI does.
# Each row's test runs at the size of the row's modules column.
MUTANT_UNITS   ?=
MUTANT_IDS     ?=
MUTANT_TABLE   ?=
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= $(TEST_TIMEOUT)

mutants:
	@BUILD=$(BUILD) SIM=$(SIM) MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  dv/mutants/run.sh $(if $(MUTANT_TABLE),--table $(MUTANT_TABLE)) $(MUTANT_IDS)

# Synthesis and timing at the ASAP7 slow corner, of the whole design or of
# one unit alone (UNIT=lk_txfmt), with the platform's default cells
UNIT          ?=
SYNTH_TOP     := $(if $(UNIT),$(UNIT),$(TOP))
SYNTH_SCOPE   := $(if $(UNIT),unit,whole)
SYNTH_DIR     := $(BUILD)/synth/$(SYNTH_TOP)$(SIZE_TAG)
SYNTH_SDC     := syn/constraints.sdc
SYNTH_THREADS ?= $(shell nproc)
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_64x256.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(synth_run)

# Formal proofs, every task of formal/*.sby, two at a time
FORMAL_DIR     := $(BUILD)/formal
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 450

formal:
	@formal/run.sh $(FORMAL_DIR) $(FORMAL_JOBS) $(FORMAL_TIMEOUT)

# Line, branch and cover point coverage of the design in Verilator, each size
# with its own build, test list, unit testbench rows and cover points of the
# test plan, against the required 90%
# Both sizes run unless MODULES is given on the command line, and a size that
# cannot be measured fails the target. make coverage-build builds only the
# top-level testbench of each size, and COVERAGE_BUILT=yes makes the next make
# coverage run on that build instead of its own.
COVERAGE_JOBS    ?= $(shell nproc)
COVERAGE_MIN     := 90
COVERAGE_BUILT   ?=
COVERAGE_MODULES := $(TEST_MODULES)
coverage_dir      = $(BUILD)/coverage$$(test $$size = 2 && echo -m2)

coverage:
	@status=0; \
	for size in $(COVERAGE_MODULES); do \
	  dv/coverage/run.sh $(if $(COVERAGE_BUILT),--built) $$size $(coverage_dir) $(COVERAGE_JOBS) $(TEST_TIMEOUT) \
	    $(COVERAGE_MIN) || { echo "coverage: MODULES=$$size failed"; status=1; }; \
	done; \
	exit $$status

coverage-build:
	@status=0; \
	for size in $(COVERAGE_MODULES); do \
	  dv/coverage/run.sh --build-only $$size $(coverage_dir) $(COVERAGE_JOBS) $(TEST_TIMEOUT) $(COVERAGE_MIN) || \
	    { echo "coverage: the build of MODULES=$$size failed"; status=1; }; \
	done; \
	exit $$status

# Layout of each unit at the slow and fast corners, outside CI
# Without PNR_UNITS every unit that the top instantiates is laid out, and a
# unit over PNR_MAX_CELLS is replaced by its own units. PNR_JOBS units run
# side by side on PNR_CORES cores each, and the largest layouts wait until
# their planned memory fits in PNR_MEMORY (GB). PNR_TIMEOUT (s) holds for
# each unit from its synthesis to its proof.
PNR_UNITS     ?=
PNR_DIR       := $(BUILD)/pnr$(SIZE_TAG)
PNR_CONFIG    := syn/config.mk
PNR_CORES     ?= 3
PNR_JOBS      ?= 3
PNR_MEMORY    ?= 20
PNR_MAX_CELLS := 40000
PNR_TIMEOUT   ?= 10800

# Gate-level test of the whole netlist, started from X
GATE_TEST    ?= std_random
GATE_SEED    ?= 1
GATE_TIMEOUT ?= 3600
GATE_DIR     := $(BUILD)/gate$(SIZE_TAG)
GATE_NETLIST := $(BUILD)/synth/$(TOP)$(SIZE_TAG)/netlist.v
GATE_CHECKER := dv/gate/lk_adapter_known_chk.sv

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-gate || status=1; \
	test $$status -eq 0 && echo "pnr: passed" || echo "pnr: failed"; \
	exit $$status

pnr-units:
	$(pnr_run)

pnr-gate:
	$(gate_run)

clean:
	rm -rf $(BUILD) obj_dir
