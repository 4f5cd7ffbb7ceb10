SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
.ONESHELL:

# SETTINGS
BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON ?= python3
VENV_PYTHON = $(abspath $(VENV))/bin/python
JOBS ?= $(shell nproc)
SEED ?= 1
TOP := hdp_top
TOP_LIST := rtl/hdp_top.f
CHECKER_LIST := rtl/checkers.f
MACRO_LIST := rtl/macros.f
LINT_CONFIG := lint/verilator.vlt
KNOWN_FAILURES := dv/known_failures.txt
MUTANT_TABLE := dv/mutants.tsv
MUTANT_UNITS ?=
# Units whose own tests pass; CI runs their share of the mutants
CI_MUTANT_UNITS := align cap cfr corr ingress lut mag mpoly prot regs seq solve
COVERAGE_MIN ?= 90
# The instrumented build counts lines and branches of rtl/ only
COVERAGE_CONFIG := lint/coverage.vlt
COVERAGE_WAIVERS := dv/coverage/waivers.txt
# Signals that the Python side of the benches reads under Verilator
PUBLIC_CONFIG := lint/public.vlt
MUTANT_TIMEOUT ?= 1800
MUTANT_PROOF_TIMEOUT ?= 3600

# NUM_CHANNELS,POLY_ORDER,MEMORY_DEPTH,LUT_NODES,CROSS_TERMS,WIDE_MODE of every build that lint reads
LINT_BUILDS ?= 4,5,3,32,2,1 4,5,3,32,2,0 4,5,3,32,0,1 1,3,1,16,1,1 2,7,4,64,4,1 8,5,3,32,2,1 4,7,1,16,4,1 \
  1,3,4,64,0,1 2,6,2,16,0,0

list_files = $(shell sed -e 's,//.*,,' -e 's,\#.*,,' $(1))
MACRO_FILES = $(call list_files,$(MACRO_LIST))

include tools/flow.mk

.PHONY: help lists lint test test-long coverage formal mutants mutants-long mutant-proofs mutants-check mutants-draw ci-mutant-units elab synth pnr clean

help:
	@echo "make lint | test [SIM=$(SIM)|verilator] | test-long | elab | synth | pnr | gate-sim | coverage | formal | mutants"
	@echo "tools and versions: tools/README.rst"

# FILE LISTS
# Every listed file must exist and every source in rtl/ must be listed, so that a new unit file
# cannot silently drop out of lint, synthesis and the tests.
lists:
	@status=0
	for list in $(TOP_LIST) $(CHECKER_LIST) $(MACRO_LIST); do
	  test -f $$list || { echo "missing file list: $$list"; status=1; continue; }
	  for file in $$(sed -e 's,//.*,,' -e 's,#.*,,' $$list); do
	    test -f $$file || { echo "$$list: missing source $$file"; status=1; }
	  done
	done
	for file in rtl/*.sv; do
	  grep -qx "$$file" $(TOP_LIST) || { echo "$(TOP_LIST): $$file is not listed"; status=1; }
	done
	for file in $$(find rtl/checkers -name '*.sv' 2>/dev/null); do
	  grep -qx "$$file" $(CHECKER_LIST) || { echo "$(CHECKER_LIST): $$file is not listed"; status=1; }
	done
	exit $$status

# LINT
lint: lists
	@status=0
	for build in $(LINT_BUILDS); do
	  IFS=, read -r channels order depth nodes cross wide <<< "$$build"
	  params="NUM_CHANNELS=$$channels POLY_ORDER=$$order MEMORY_DEPTH=$$depth LUT_NODES=$$nodes CROSS_TERMS=$$cross WIDE_MODE=$$wide"
	  echo "lint $(TOP) $$params"
	  verilator --lint-only -Wall --top-module $(TOP) $(LINT_CONFIG) $$(for p in $$params; do echo -G$$p; done) \
	    -f $(TOP_LIST) $(addprefix -v ,$(MACRO_FILES)) || status=1
	  slang -q --top $(TOP) $$(for p in $$params; do echo -G $$p; done) -f $(TOP_LIST) \
	    $(addprefix -v ,$(MACRO_FILES)) || status=1
	done
	echo "lint $(TOP) with bound checkers"
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_CONFIG) -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(addprefix -v ,$(MACRO_FILES)) || status=1
	slang -q --top $(TOP) -f $(TOP_LIST) -f $(CHECKER_LIST) $(addprefix -v ,$(MACRO_FILES)) || status=1
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; else echo "lint: clean"; fi
	exit $$status

# TESTS
# scripts/run_tests.py finds the benches, calls bench-build once per bench and bench-run once per
# test, and compares the results with $(KNOWN_FAILURES).
# Statistical runs that take longer than the rest of the suite stay out of make test and run with
# make test-long: every module named test_*_long and the tests below. The three-round cross-term
# comparison and the lstsq check of the largest build (a SOLVE of about 447,000 cycles) join them.
# Each took over half an hour in the checked build. The fast build runs them in about 7 and 3
# minutes, which CI's half hour has no room for.
LONG_TESTS ?= test_*_long test_ep_accuracy test_recovery.test_ten_rounds_no_fault \
  test_fault_recovery.test_trip_sweep_over_solve test_xterm_adapt.test_xterm_three_rounds \
  test_xterm_lstsq
comma := ,
empty :=
space := $(empty) $(empty)
# Benches with a fast flavour run the tests of $(CHECKED_TESTS) in the checked build and the rest in
# the fast one. TEST_FLAVOUR=checked or fast puts every test of those benches in one build.
CHECKED_TESTS := dv/checked_tests.txt
TEST_FLAVOUR ?= split
# The CFR settings of the sample-path tests go over APB. A full run also takes the tests below over
# the registers' stand-in (+hdp_cfg_force), which the test plan requires to pass as well. ONLY with
# CFG_ROUTE=force runs a selection on the stand-in alone.
CFG_ROUTE ?= apb
ifeq ($(filter apb force,$(CFG_ROUTE)),)
$(error CFG_ROUTE is apb or force, not $(CFG_ROUTE))
endif
FORCED_TESTS ?= test_sample_cfr.cfr_clustered_peaks test_sample_path.reset_mid_traffic
SIM_PLUSARGS := $(if $(filter force,$(CFG_ROUTE)),+hdp_cfg_force)
run_tests = $(PYTHON) scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) --out $(BUILD)/test/$(SIM) \
  --known $(KNOWN_FAILURES) --checked $(CHECKED_TESTS) --flavour $(TEST_FLAVOUR) \
  $(if $(BENCHES),$(addprefix --bench ,$(BENCHES)))

test: venv-check
	@$(run_tests) $(if $(ONLY),--only '$(ONLY)' --route $(CFG_ROUTE),--skip '$(subst $(space),$(comma),$(strip $(LONG_TESTS)))' \
	  --forced '$(subst $(space),$(comma),$(strip $(FORCED_TESTS)))')

# The twenty-trial runs take up to an hour each on a loaded machine.
LONG_TIMEOUT ?= 10800

test-long: venv-check
	@TIMEOUT=$(LONG_TIMEOUT) $(run_tests) --only '$(or $(ONLY),$(subst $(space),$(comma),$(strip $(LONG_TESTS))))'

venv-check:
	@test -x $(VENV_PYTHON) || { echo "no Python environment at $(VENV) (create it as .ci/run does)"; exit 1; }
	$(VENV_PYTHON) -c 'import cocotb' || { echo "cocotb is missing from $(VENV)"; exit 1; }

# ONE BENCH
# Called as make bench-build BENCH=dv/unit/lut SIM=... and make bench-run BENCH=... MODULE=test_lut.
ifdef BENCH
include $(BENCH)/bench.mk
ifndef TOPLEVEL
$(error $(BENCH)/bench.mk sets no TOPLEVEL)
endif
SOURCES ?= rtl/$(TOPLEVEL).f
BENCH_SOURCES ?= $(wildcard $(BENCH)/*.sv)
PARAMETERS ?=
DUT ?= $(TOPLEVEL)
TIMEOUT ?= 1800
BENCH_NAME := $(subst /,-,$(patsubst dv/%,%,$(patsubst %/,%,$(BENCH))))

# FLAVOURS
# A bench whose bench.mk sets FAST_DEFINES also builds as FLAVOUR=fast: its testbench top without the
# stand-ins, and without the bound checkers. The simulator runs that build several times faster.
# scripts/run_tests.py runs the tests of dv/checked_tests.txt in the checked build and the rest fast.
FLAVOUR ?= checked
ifeq ($(FLAVOUR),fast)
ifndef FAST_DEFINES
$(error $(BENCH) has no fast flavour (its bench.mk sets no FAST_DEFINES))
endif
BENCH_DEFINES := $(FAST_DEFINES)
else ifneq ($(FLAVOUR),checked)
$(error FLAVOUR is checked or fast, not $(FLAVOUR))
endif
BENCH_DEFINES ?=

BENCH_OUT ?= $(BUILD)/sim/$(SIM)$(if $(LINE_COVERAGE),-coverage)/$(BENCH_NAME)$(if $(filter fast,$(FLAVOUR)),-fast)
RUN_OUT ?= $(BENCH_OUT)/$(MODULE)
BENCH_RTL := $(call list_files,$(SOURCES))
CHECKER_FILES := $(if $(filter fast,$(FLAVOUR)),,$(wildcard $(patsubst rtl/%.sv,rtl/checkers/%_chk.sv,$(filter rtl/%.sv,$(BENCH_RTL)))))
BENCH_DEPS := $(SOURCES) $(BENCH_RTL) $(CHECKER_FILES) $(BENCH_SOURCES) $(MACRO_FILES) $(BENCH)/bench.mk \
  $(PUBLIC_CONFIG) $(if $(LINE_COVERAGE),$(COVERAGE_CONFIG))

COCOTB_ENV = COCOTB_TEST_MODULES=$(MODULE) COCOTB_TOPLEVEL=$(TOPLEVEL) \
  COCOTB_RESULTS_FILE=$(abspath $(RUN_OUT))/results.xml COCOTB_RANDOM_SEED=$(SEED) HDP_CFG_ROUTE=$(CFG_ROUTE) \
  $(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
  PYTHONPATH=$(abspath $(BENCH)):$(abspath dv):$(abspath dv/model) PYGPI_PYTHON_BIN=$(VENV_PYTHON) \
  GPI_USERS="$$($(VENV_PYTHON) -m cocotb_tools.config --libpython);$$($(VENV_PYTHON) -m cocotb_tools.config --pygpi-entry-point)"
endif

.PHONY: bench-build bench-run bench-flavours venv-check
bench-build: bench-build-$(SIM)
bench-run: bench-run-$(SIM)

bench-flavours:
	@echo checked $(if $(FAST_DEFINES),fast)

# Verilator builds every bench too, for line and branch coverage and as a second simulator. Only the
# signals of $(PUBLIC_CONFIG) are public, since making every signal public doubles the simulation
# time.
VERILATOR_BENCH_FLAGS = --vpi $(PUBLIC_CONFIG) --prefix Vtop -o Vtop --timescale 1ns/1ps --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O3 \
  $(if $(LINE_COVERAGE),--coverage-line --coverage-user $(COVERAGE_CONFIG))
# The model's hot code is compiled at -O2 rather than Verilator's -Os, for about a quarter less
# simulation time at half again the compile time.
VERILATOR_OPT_FAST ?= -O2

.PHONY: bench-build-verilator bench-run-verilator
bench-build-verilator: $(BENCH_OUT)/obj/Vtop

$(BENCH_OUT)/obj/Vtop: $(BENCH_DEPS)
	@mkdir -p $(BENCH_OUT)
	libdir=$$($(VENV_PYTHON) -m cocotb_tools.config --lib-dir)
	share=$$($(VENV_PYTHON) -m cocotb_tools.config --share)
	verilator -cc --exe -Mdir $(BENCH_OUT)/obj --top-module $(TOPLEVEL) $(VERILATOR_BENCH_FLAGS) \
	  $(addprefix -G,$(PARAMETERS)) $(addprefix +define+,$(BENCH_DEFINES)) -LDFLAGS "-Wl,-rpath,$$libdir -L$$libdir -lcocotbvpi_verilator" \
	  $(addprefix -f ,$(SOURCES)) $(CHECKER_FILES) $(BENCH_SOURCES) $(addprefix -v ,$(MACRO_FILES)) \
	  $$share/lib/verilator/verilator.cpp > $(BENCH_OUT)/build.log 2>&1
	$(MAKE) -s $(if $(SHARED_JOBS),,-j $(JOBS)) -C $(BENCH_OUT)/obj -f Vtop.mk OPT_FAST=$(VERILATOR_OPT_FAST) \
	  >> $(BENCH_OUT)/build.log 2>&1

bench-run-verilator:
	@rm -rf $(RUN_OUT) && mkdir -p $(RUN_OUT)
	status=0
	$(COCOTB_ENV) timeout $(TIMEOUT) $(BENCH_OUT)/obj/Vtop +verilator+rand+reset+2 +verilator+seed+$(SEED) $(SIM_PLUSARGS) \
	  $(if $(LINE_COVERAGE),+verilator+coverage+file+$(abspath $(RUN_OUT))/coverage.dat +hdp_functional_coverage) \
	  > $(RUN_OUT)/sim.log 2>&1 || status=$$?
	echo $$status > $(RUN_OUT)/exit_code
	exit $$status

# COVERAGE
# The same tests as make test, under Verilator with rtl/ instrumented. Test failures are the business
# of make test; this target judges the coverage they reach, and fails on a run that left no data.
# The summary of the last run is kept so that the longest tests start first. Every test runs in the
# checked build of its bench, which holds the same design as the fast one, so that each bench is
# built once.
COVERAGE_OUT = $(BUILD)/test/verilator-coverage

# Every bench is built before the first test, all builds sharing the JOBS slots of one job server,
# because an instrumented top-level build takes tens of CPU minutes and built alone on one core it
# would hold back every test of its bench.
COVERAGE_BENCHES = dv/top $(sort $(patsubst %/,%,$(dir $(wildcard dv/unit/*/test_*.py dv/params/*/test_*.py))))

.PHONY: coverage-builds
coverage-builds: $(addprefix coverage-build/,$(COVERAGE_BENCHES))

coverage-build/%:
	+@$(MAKE) -s --no-print-directory bench-build BENCH=$* SIM=verilator LINE_COVERAGE=1 SHARED_JOBS=1 \
	  > $(BUILD)/coverage/build-$(subst /,-,$*).log 2>&1 || echo "coverage: build of $* failed"

coverage: venv-check
	@start=$$SECONDS
	history=$$(mktemp)
	cp $(COVERAGE_OUT)/summary.json $$history 2> /dev/null || true
	rm -rf $(COVERAGE_OUT) $(BUILD)/coverage && mkdir -p $(COVERAGE_OUT) $(BUILD)/coverage
	if [ -s $$history ]; then cp $$history $(COVERAGE_OUT)/summary.json; fi
	rm -f $$history
	$(MAKE) -s --no-print-directory -j $(JOBS) coverage-builds
	echo "coverage: builds took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s with $(JOBS) jobs"
	$(PYTHON) scripts/run_tests.py --sim verilator --coverage --jobs $(JOBS) --out $(COVERAGE_OUT) \
	  --known $(KNOWN_FAILURES) --checked $(CHECKED_TESTS) --flavour checked \
	  --skip '$(subst $(space),$(comma),$(strip $(LONG_TESTS)))' > $(BUILD)/coverage/tests.log 2>&1 || true
	tail -1 $(BUILD)/coverage/tests.log
	echo "coverage: builds and tests took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s with $(JOBS) jobs"
	data=$$(find $(COVERAGE_OUT) -name coverage.dat | sort)
	test -n "$$data" || { echo "coverage: no coverage data was written"; exit 1; }
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$data
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat
	verilator_coverage --annotate $(BUILD)/coverage/annotated --annotate-all $(BUILD)/coverage/merged.dat > /dev/null
	status=0
	$(PYTHON) scripts/coverage_report.py --min $(COVERAGE_MIN) --waivers $(COVERAGE_WAIVERS) \
	  --runs $(COVERAGE_OUT)/summary.json --out $(BUILD)/coverage/report.txt $(BUILD)/coverage/merged.dat || status=1
	PYTHONPATH=dv/top:dv:dv/model $(VENV_PYTHON) dv/top/coverage_model.py --report $(BUILD)/coverage/functional.txt \
	  --runs $(COVERAGE_OUT)/summary.json $(COVERAGE_OUT) || status=1
	exit $$status

# FORMAL
# Paths in the [files] section of a job are taken from the repository root. Every task of every job
# runs as a call of its own, JOBS at a time, the longest of the last run first. Every task must end
# in PASS; a task that did not run, a time-out and an unfinished proof are failures.
# Each task gets a work folder of its own with -d. With --prefix the tasks of one job share one
# status database beside their folders, and two of them running at once can fail on it.
# The eight-channel sequencer proof with the pairing properties takes up to 25 minutes.
FORMAL_TIMEOUT ?= 3600
FORMAL_OUT = $(BUILD)/formal
FORMAL_TIMES = $(BUILD)/formal-times.txt

formal:
	@jobs=$$(ls formal/*.sby 2>/dev/null) || { echo "formal: no formal/*.sby to prove"; exit 1; }
	rm -rf $(FORMAL_OUT) && mkdir -p $(FORMAL_OUT)
	start=$$SECONDS
	# one line per task: job, work folder, task name (none for a job without tasks)
	for job in $$jobs; do
	  name=$$(basename $$job .sby)
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;s/#.*//;s/:.*//;p}' $$job | xargs)
	  if [ -z "$$tasks" ]; then
	    echo "$$job $$name"
	  else
	    for task in $$tasks; do echo "$$job $${name}_$$task $$task"; done
	  fi
	done > $(FORMAL_OUT)/tasks.txt
	while read -r job folder task; do
	  echo "$$(awk -v f=$$folder '$$2 == f {print $$1}' $(FORMAL_TIMES) 2>/dev/null | head -1) $$job $$folder $$task"
	done < $(FORMAL_OUT)/tasks.txt | sort -k1,1nr | cut -d' ' -f2- > $(FORMAL_OUT)/order.txt
	export FORMAL_OUT=$(FORMAL_OUT) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT)
	xargs -P $(JOBS) -L 1 bash -c '
	  job=$$0 folder=$$1 task=$${2:-}
	  begin=$$SECONDS
	  timeout $$FORMAL_TIMEOUT sby -f -d $$FORMAL_OUT/$$folder $$job $$task \
	    > $$FORMAL_OUT/$$folder.log 2>&1
	  echo $$? > $$FORMAL_OUT/$$folder.exit
	  echo $$(( SECONDS - begin )) > $$FORMAL_OUT/$$folder.seconds' < $(FORMAL_OUT)/order.txt
	status=0
	: > $(FORMAL_TIMES).new
	while read -r job folder task; do
	  seconds=$$(cat $(FORMAL_OUT)/$$folder.seconds 2>/dev/null || echo 0)
	  echo "$$seconds $$folder" >> $(FORMAL_TIMES).new
	  code=$$(cat $(FORMAL_OUT)/$$folder.exit 2>/dev/null || echo none)
	  if [ ! -f $(FORMAL_OUT)/$$folder/config.sby ]; then
	    echo "formal $$folder: no task ran (sby exit $$code), see $(FORMAL_OUT)/$$folder.log"
	    status=1
	    continue
	  fi
	  result=$$(cut -d' ' -f1 $(FORMAL_OUT)/$$folder/status 2>/dev/null || echo UNFINISHED)
	  mode=$$(sed -n 's/^mode \+//p' $(FORMAL_OUT)/$$folder/config.sby)
	  depth=$$(sed -n 's/^depth \+//p' $(FORMAL_OUT)/$$folder/config.sby)
	  engine=$$(sed -n '/^\[engines\]/{n;p}' $(FORMAL_OUT)/$$folder/config.sby)
	  echo "formal $$folder: $$result (mode $$mode, depth $${depth:-20}, $$engine, $$seconds s)"
	  if [ "$$code" != 0 ]; then
	    echo "formal $$folder: sby exit $$code, $$(grep -m1 -E 'ERROR|Error' $(FORMAL_OUT)/$$folder.log || echo 'see the log')"
	    status=1
	  fi
	  [ "$$result" = PASS ] || status=1
	done < $(FORMAL_OUT)/tasks.txt
	mv $(FORMAL_TIMES).new $(FORMAL_TIMES)
	echo "formal: $$(wc -l < $(FORMAL_OUT)/tasks.txt) tasks in $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s with $(JOBS) jobs"
	exit $$status

# MUTANTS
mutant_options = --table $(MUTANT_TABLE) --sim $(SIM) --venv $(VENV) --jobs $(JOBS) \
  --long '$(strip $(LONG_TESTS))' $(if $(MUTANT_UNITS),--units '$(MUTANT_UNITS)') \
  $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)') $(if $(MUTANT_TEST),--test '$(MUTANT_TEST)')

mutants: venv-check
	@$(PYTHON) scripts/mutants.py run $(mutant_options) --out $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT)

# Rows judged by a make test-long test, each verdict recorded in dv/mutants_long.tsv. Not part of CI,
# because one run takes tens of minutes.
mutants-long: venv-check
	@$(PYTHON) scripts/mutants.py run --long-runs $(mutant_options) --out $(BUILD)/mutants-long \
	  --timeout $(LONG_TIMEOUT)

# Equivalence rows only, each proof followed by its control. Not part of CI, because one proof takes
# one to 75 minutes on a loaded machine.
mutant-proofs: venv-check
	@$(PYTHON) scripts/mutants.py run --proofs $(mutant_options) --out $(BUILD)/mutant-proofs \
	  --timeout $(MUTANT_PROOF_TIMEOUT)

mutants-check:
	@$(PYTHON) scripts/mutants.py check --table $(MUTANT_TABLE)

ci-mutant-units:
	@echo $(CI_MUTANT_UNITS)

# Draws new rows once; the seed is recorded in the table.
mutants-draw:
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --count $(or $(COUNT),30) --seed $(or $(MUTANT_SEED),$(SEED)) \
	  $(if $(MUTANT_SINCE),--since $(MUTANT_SINCE))

clean:
	rm -rf $(BUILD)/sim $(BUILD)/test $(BUILD)/coverage $(BUILD)/formal $(BUILD)/mutants $(BUILD)/mutants-long $(BUILD)/mutant-proofs $(BUILD)/lint \
	  $(BUILD)/elab $(BUILD)/synth $(BUILD)/pnr
