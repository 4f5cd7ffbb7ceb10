SIM ?= poppy

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# SIMULATION
# poppy compiles and runs in one call, so a bench has no separate build step. The sample path
# starts from a random state drawn from SEED. A failed cocotb test still exits 0, so
# scripts/run_tests.py reads results.xml as well as the exit code.
#
# FLAVOUR=fast is built by poppy verilate with cocotb's Verilator harness, which poppy compiles to a
# program of its own. A force or a concurrent assertion anywhere in the build steps that program down
# to the slow form, which poppy reports at build time; the build then fails, because the tests of the
# fast flavour are only sized for the fast form. The run draws every register and memory of the
# build from SEED (+verilator+rand+reset+2), where the checked flavour draws those of DUT only.
# Only the signals of $(PUBLIC_CONFIG) are public, as in the Verilator build: with --public-flat-rw
# a closed-loop test (test_verify_trace) took a third more CPU time.
POPPY_FAST_FLAGS = -cc --exe --vpi $(PUBLIC_CONFIG) --prefix Vtop -o Vtop --timescale 1ns/1ps --assert \
  --x-assign unique --x-initial unique
POPPY_FAST_BIN = $(BENCH_OUT)/pv/Vtop

# This file is read before the bench's settings, so the fast build is a recipe rather than a file
# target: bench-build always builds, and bench-run refuses a program older than its sources.
.PHONY: bench-build-poppy bench-run-poppy
ifeq ($(FLAVOUR),fast)
bench-build-poppy:
	@rm -rf $(BENCH_OUT)/pv && mkdir -p $(BENCH_OUT)/pv
	libdir=$$($(VENV_PYTHON) -m cocotb_tools.config --lib-dir)
	share=$$($(VENV_PYTHON) -m cocotb_tools.config --share)
	$(POPPY) verilate -Mdir $(BENCH_OUT)/pv --top-module $(TOPLEVEL) $(POPPY_FAST_FLAGS) \
	  $(addprefix -G,$(PARAMETERS)) $(addprefix +define+,$(BENCH_DEFINES)) \
	  -LDFLAGS "-Wl,-rpath,$$libdir -L$$libdir -lcocotbvpi_verilator" \
	  $(addprefix -f ,$(SOURCES)) $(BENCH_SOURCES) $(addprefix -v ,$(MACRO_FILES)) \
	  $$share/lib/verilator/verilator.cpp > $(BENCH_OUT)/build.log 2>&1 \
	  || { tail -20 $(BENCH_OUT)/build.log; exit 1; }
	if grep -q 'stepped down to a slower program' $(BENCH_OUT)/build.log; then
	  grep 'stepped down' $(BENCH_OUT)/build.log
	  echo "$(BENCH) FLAVOUR=fast: poppy built the slow form, see $(BENCH_OUT)/build.log"
	  exit 1
	fi
	$(MAKE) -s -j $(JOBS) -C $(BENCH_OUT)/pv -f Vtop.mk >> $(BENCH_OUT)/build.log 2>&1 \
	  || { tail -20 $(BENCH_OUT)/build.log; exit 1; }

bench-run-poppy:
	@test -x $(POPPY_FAST_BIN) || { echo "no fast build of $(BENCH): run make bench-build FLAVOUR=fast"; exit 1; }
	stale=$$(find $(BENCH_DEPS) tools/flow.mk -newer $(POPPY_FAST_BIN))
	test -z "$$stale" || { echo "the fast build of $(BENCH) is older than $$stale: run make bench-build FLAVOUR=fast"; exit 1; }
	rm -rf $(RUN_OUT) && mkdir -p $(RUN_OUT)
	status=0
	$(COCOTB_ENV) timeout $(TIMEOUT) $(POPPY_FAST_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(SIM_PLUSARGS) \
	  > $(RUN_OUT)/sim.log 2>&1 || status=$$?
	echo $$status > $(RUN_OUT)/exit_code
	exit $$status
else
bench-build-poppy:
	@mkdir -p $(BENCH_OUT)
	$(POPPY) elab --top $(TOPLEVEL) $(foreach p,$(PARAMETERS),-G $(p)) $(addprefix +define+,$(BENCH_DEFINES)) \
	  $(addprefix -f ,$(SOURCES)) $(CHECKER_FILES) $(BENCH_SOURCES) $(addprefix -v ,$(MACRO_FILES)) \
	  > $(BENCH_OUT)/build.log 2>&1

bench-run-poppy:
	@rm -rf $(RUN_OUT) && mkdir -p $(RUN_OUT)
	status=0
	$(COCOTB_ENV) timeout $(TIMEOUT) $(POPPY) sim --top $(TOPLEVEL) $(foreach p,$(PARAMETERS),-G $(p)) \
	  --timescale 1ns/1ps --seed $(SEED) --two-state=random:$(SEED) --two-state-module $(DUT) $(SIM_PLUSARGS) \
	  --cache $(abspath $(BENCH_OUT))/cache \
	  -vpi $$($(VENV_PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) \
	  $(addprefix +define+,$(BENCH_DEFINES)) $(addprefix -f ,$(SOURCES)) $(CHECKER_FILES) $(BENCH_SOURCES) \
	  $(addprefix -v ,$(MACRO_FILES)) > $(RUN_OUT)/sim.log 2>&1 || status=$$?
	echo $$status > $(RUN_OUT)/exit_code
	exit $$status
endif

# ELABORATION CHECK
# The chip rules refuse latches, combinational loops, undriven and multiply driven nets.
elab: lists
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(addprefix --ours ,$(MACRO_FILES)) \
	  -f $(TOP_LIST) 2>&1 | tee $(BUILD)/elab/lint.log
	echo "elab: clean"

# SYNTHESIS
# The libraries of the slow corner come from the flow's own platform settings through syn/config.mk.
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk)
orfs_value = $(shell $(ORFS) NUM_CHANNELS=$(1) print-$(2) 2>/dev/null | sed -n 's/^$(2): //p')
SYNTH_CHANNELS ?= 4
# WIDE_MODE of the synthesized build; make synth SYNTH_WIDE=0 gives the build without wide mode
SYNTH_WIDE ?= 1
PNR_CHANNELS ?= 1
SYNTH_THREADS ?= $(JOBS)
# setup uncertainty of synthesis: the constraints' 50 ps and 200 ps for layout
SYNTH_SETUP_UNCERTAINTY ?= 250

flow-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts/flow"; exit 1; }
	for tool in $(GATESYN) $(LAYPNR) $(EQCHECK); do
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }
	done

# $(call run_synthesis,channels,out folder)
define run_synthesis
	libs="$(call orfs_value,$(1),LIB_FILES)"
	test -n "$$libs" || { echo "no libraries from syn/config.mk"; exit 1; }
	mkdir -p $(2)
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(2) SYNTH_LIBS="$$libs" SYNTH_FILE_LIST=$(TOP_LIST) \
	  SYNTH_PARAMS="NUM_CHANNELS=$(1) WIDE_MODE=$(SYNTH_WIDE)" SYNTH_SDC=syn/hdp_top.sdc SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_SETUP_UNCERTAINTY=$(SYNTH_SETUP_UNCERTAINTY) \
	  $(GATESYN) tools/synth.tcl > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }
	grep -E '^(Warning|ERROR|Note: \[FLOW-04[0-6]\])' $(2)/synth.log || true
endef

synth: flow-check lists
	@$(call run_synthesis,$(SYNTH_CHANNELS),$(abspath $(BUILD))/synth)
	echo "area: $(BUILD)/synth/area.rpt, timing: $(BUILD)/synth/timing_setup.rpt"
	cat $(BUILD)/synth/slack.rpt

# Area by unit: the same synthesis with the units kept as modules of their own. Units repeated per
# channel are built flat at more than one channel, so the one-channel build gives their share.
SYNTH_UNITS ?= hdp_ingress hdp_cfr hdp_lut hdp_mpoly hdp_prot hdp_cap hdp_align hdp_corr hdp_solve hdp_seq hdp_regs

synth-units: flow-check lists
	@export SYNTH_KEEP="$(SYNTH_UNITS)"
	$(call run_synthesis,$(SYNTH_CHANNELS),$(abspath $(BUILD))/synth-units)
	awk '/^=== .* ===$$/ {unit = $$2} /cells$$/ && unit != "" {printf "%-12s %9d cells %12.1f um2\n", unit, $$1, $$2; unit = ""}' \
	  $(BUILD)/synth-units/area.rpt

# LAYOUT
# The router takes the stock flow's scripts and the netlist of our synthesis. pnr-stage runs the
# flow up to PNR_TARGET (floorplan, place, cts, grt, route or finish) on the netlist already in
# build/pnr/synth. Once the netlist has been copied in, the -o options keep make from redoing
# every stage on each call.
PNR_OUT = $(abspath $(BUILD))/pnr
PNR_FLOW = $(ORFS) NUM_CHANNELS=$(PNR_CHANNELS) WORK_HOME=$(PNR_OUT)/flow \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(PNR_OUT)/synth/$(TOP).v \
  VERILOG_FILES=$(PNR_OUT)/synth/$(TOP).v \
  NUM_CORES=$(JOBS)
PNR_RESULTS = $(PNR_OUT)/flow/results/asap7/$(TOP)_$(PNR_CHANNELS)ch/base
PNR_TARGET ?= finish

pnr: flow-check lists
	@$(call run_synthesis,$(PNR_CHANNELS),$(PNR_OUT)/synth)
	rm -rf $(PNR_OUT)/flow
	start=$$(date +%s)
	$(PNR_FLOW) finish 2>&1 | tee $(PNR_OUT)/flow.log | grep -E '^(Elapsed|\[ERROR|Error)' || true
	echo "pnr: flow took $$(( ($$(date +%s) - start) / 60 )) minutes"
	status=0
	$(PYTHON) scripts/layout_check.py $(PNR_RESULTS) || status=1
	if [ -f $(PNR_RESULTS)/6_final.v ]; then
	  $(MAKE) --no-print-directory equivalence || status=1
	else
	  echo "equivalence: no routed netlist"; status=1
	fi
	exit $$status

pnr-synth: flow-check lists
	@$(call run_synthesis,$(PNR_CHANNELS),$(PNR_OUT)/synth)

pnr-stage: flow-check
	@test -f $(PNR_OUT)/synth/$(TOP).v || { echo "pnr-stage: no netlist in $(PNR_OUT)/synth (run make pnr-synth)"; exit 1; }
	copied=$$(test -f $(PNR_RESULTS)/1_2_yosys.v && echo "-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc" || true)
	$(PNR_FLOW) $$copied $(PNR_TARGET) 2>&1 \
	  | tee $(PNR_OUT)/flow-$(PNR_TARGET).log | grep -E '^(Elapsed|\[ERROR|Error)' || true

layout-check:
	@$(PYTHON) scripts/layout_check.py $(PNR_RESULTS)

# FOUR-CHANNEL PLACEMENT
# The full-size netlist goes through the stock flow's floorplan and placement, whose repair step
# buffers the high-fanout nets that the timing report of make synth leaves bare. The timing of
# 3_4 (repair) and 3_5 (detailed placement) is printed from the flow's own reports, and with
# PLACE_STAGE=cts that of the clock tree and its timing repair as well.
PLACE_CHANNELS ?= $(SYNTH_CHANNELS)
PLACE_STAGE ?= place
PLACE_TIMING = 3_resizer 3_detailed_place $(if $(filter cts,$(PLACE_STAGE)),4_cts_final)
PLACE_OUT = $(abspath $(BUILD))/place
PLACE_FLOW = $(ORFS) NUM_CHANNELS=$(PLACE_CHANNELS) WORK_HOME=$(PLACE_OUT)/flow \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(PLACE_OUT)/synth/$(TOP).v \
  VERILOG_FILES=$(PLACE_OUT)/synth/$(TOP).v \
  NUM_CORES=$(JOBS)
PLACE_REPORTS = $(PLACE_OUT)/flow/reports/asap7/$(TOP)_$(PLACE_CHANNELS)ch/base
PLACE_RESULTS = $(PLACE_OUT)/flow/results/asap7/$(TOP)_$(PLACE_CHANNELS)ch/base

pnr-place: flow-check lists
	@$(call run_synthesis,$(PLACE_CHANNELS),$(PLACE_OUT)/synth)
	rm -rf $(PLACE_OUT)/flow
	start=$$(date +%s)
	$(PLACE_FLOW) $(PLACE_STAGE) 2>&1 | tee $(PLACE_OUT)/flow.log | grep -E '^(Elapsed|\[ERROR|Error)' || true
	echo "pnr-place: flow took $$(( ($$(date +%s) - start) / 60 )) minutes"
	status=0
	for report in $(PLACE_TIMING); do
	  test -f $(PLACE_REPORTS)/$$report.rpt || { echo "pnr-place: no $$report.rpt, see $(PLACE_OUT)/flow.log"; status=1; continue; }
	  echo "$$report:"
	  grep -E '^(tns|wns|worst slack)' $(PLACE_REPORTS)/$$report.rpt || { echo "pnr-place: no slack in $$report.rpt"; status=1; }
	done
	if [ "$(PLACE_STAGE)" = cts ]; then
	  $(PYTHON) scripts/layout_check.py --clock-tree $(PLACE_RESULTS) || status=1
	fi
	exit $$status

.PHONY: pnr-place

# EQUIVALENCE
# The routed netlist is proved against the RTL in two eqcheck jobs that meet at the netlist of
# synthesis. The first proves that netlist against the reference of gatesyn ref, guided by the
# stages that synthesis kept (mode replace, registers free). The second proves the routed netlist
# against the synthesized one register by register (mode strict). Only exit 0 passes.
#
# EQ_PLANT=1 runs the same jobs on a copy of the candidate with one gate changed, and then passes
# only on exit 1, so that each step is seen to refuse a netlist that differs.
EQ_OUT = $(PNR_OUT)/equivalence$(if $(EQ_PLANT),-planted)
EQ_SYNTH_NETLIST ?= $(PNR_OUT)/synth/$(TOP).v
EQ_STAGES ?= $(PNR_OUT)/synth/stages
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_WALL ?= 3600
EQ_LAYOUT_WALL ?= 1200
EQ_PLANT ?=

equivalence: equivalence-rtl equivalence-layout

# $(call eq_candidate,netlist,copy,options) copies the candidate with syn/netlist_copy.py, which
# under EQ_PLANT changes one gate of the copy.
define eq_candidate
	test -f $(1) || { echo "equivalence: no netlist at $(1)"; exit 1; }
	$(PYTHON) syn/netlist_copy.py $(3) $(if $(EQ_PLANT),--plant) $(1) $(2) | sed 's/^/equivalence: /'
endef

# $(call eq_run,step) runs the job in $$out. eqcheck refuses inputs in its working folder and paths
# through links, so the job runs in the real folder with the netlists one level below.
define eq_run
	start=$$(date +%s)
	status=0
	cd $$(realpath $$out) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?
	seconds=$$(( $$(date +%s) - start ))
	if [ -z "$(EQ_PLANT)" ]; then
	  test $$status = 0 && echo "equivalence: $(1) proved in $$seconds s" \
	    || { tail -20 eqcheck.log; echo "equivalence: $(1) FAILED (exit $$status, $$seconds s)"; exit 1; }
	else
	  grep 'diagnosis: suspect' eqcheck.log | cut -c1-300 || true
	  test $$status = 1 && echo "equivalence: $(1) refused the planted difference in $$seconds s" \
	    || { tail -20 eqcheck.log; echo "equivalence: $(1) gave exit $$status on a planted difference, not 1"; exit 1; }
	fi
endef

# eq_libraries writes the list in $$libs as a job file takes it.
eq_libraries = [$$(echo $$libs | sed -e "s/\([^ ]*\)/'\1'/g" -e 's/ /, /g')]

equivalence-rtl: flow-check
	@out=$(EQ_OUT)/rtl
	rm -rf $$out && mkdir -p $$out/inputs
	libs="$(call orfs_value,$(PNR_CHANNELS),LIB_FILES)"
	test -n "$$libs" || { echo "no libraries from syn/config.mk"; exit 1; }
	$(GATESYN) ref --top $(TOP) -G NUM_CHANNELS=$(PNR_CHANNELS) $$(for lib in $$libs; do echo --lib $$lib; done) \
	  -o $$out/inputs/ref.v --findings $$out/inputs/ref.found -f $(TOP_LIST) > $$out/ref.log 2>&1
	$(call eq_candidate,$(EQ_SYNTH_NETLIST),$$out/inputs/synth.v)
	cp -r $(EQ_STAGES) $$out/inputs/stages
	{
	  echo "input_paths:"
	  echo "  - ['inputs/ref.v', 'inputs/ref.v.boxes']"
	  echo "  - ['inputs/synth.v', 'inputs/ref.v.boxes']"
	  echo "verilog_design1_top: '$(TOP)'"
	  echo "verilog_design2_top: '$(TOP)'"
	  echo "liberty_files: $(eq_libraries)"
	  echo "mode: replace"
	  echo "reset: {rst_n: 0}"
	  echo "reset_cycles: 1"
	  echo "golden_x: free"
	  echo "coarse_cells: true"
	  echo "clock: ['clk']"
	  echo "hints: ['inputs/stages']"
	  echo "budget_wall_s: $(EQ_WALL)"
	  echo "threads: $(JOBS)"
	  echo "report_json: report.json"
	} > $$out/job.yaml
	$(call eq_run,RTL against synthesis)

# Layout buffers, resizes and ties off, and keeps the instance names of registers and macros, so
# registers and macro pins pair by name. The tap, fill and decap cells have no connection and no
# library entry, so they are left out of the copy. no_guess is not set, because layout removes
# registers that nothing reads (141 of the one-channel build), which the job lets go.
equivalence-layout: flow-check
	@out=$(EQ_OUT)/layout
	rm -rf $$out && mkdir -p $$out/inputs
	libs="$(call orfs_value,$(PNR_CHANNELS),LIB_FILES)"
	test -n "$$libs" || { echo "no libraries from syn/config.mk"; exit 1; }
	test -f $(EQ_SYNTH_NETLIST) || { echo "equivalence: no netlist at $(EQ_SYNTH_NETLIST)"; exit 1; }
	cp $(EQ_SYNTH_NETLIST) $$out/inputs/synth.v
	$(call eq_candidate,$(EQ_NETLIST),$$out/inputs/routed.v,--drop-unconnected)
	{
	  echo "input_paths:"
	  echo "  - ['inputs/synth.v']"
	  echo "  - ['inputs/routed.v']"
	  echo "verilog_design1_top: '$(TOP)'"
	  echo "verilog_design2_top: '$(TOP)'"
	  echo "liberty_files: $(eq_libraries)"
	  echo "mode: strict"
	  echo "clock: ['clk']"
	  echo "budget_wall_s: $(EQ_LAYOUT_WALL)"
	  echo "threads: $(JOBS)"
	  echo "report_json: report.json"
	} > $$out/job.yaml
	$(call eq_run,synthesis against layout)

# The simulator and the elaboration check are needed by every CI run.
tools-check:
	@for tool in $(GATESYN) $(POPPY); do
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }
	done

.PHONY: flow-check equivalence equivalence-rtl equivalence-layout tools-check synth-units pnr-synth pnr-stage layout-check

# GATE-LEVEL SIMULATION
# The routed netlist of make pnr (or GATE_NETLIST, such as the synthesized one) runs from an
# unknown state with the platform's cell models and no specify blocks: a reset test that every
# control output is known, then the identity case of the sample-path test.
GATE_NETLIST ?= $(PNR_RESULTS)/6_final.v
GATE_OUT = $(abspath $(BUILD))/gate
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TESTS ?= test_gate_reset test_sample_path.random_traffic_identity

gate-sim: venv-check
	@test -f $(GATE_NETLIST) || { echo "gate-sim: no netlist at $(GATE_NETLIST) (run make pnr first)"; exit 1; }
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts/flow"; exit 1; }
	rm -rf $(GATE_OUT) && mkdir -p $(GATE_OUT)
	channels=$$(sed -n 's/^ *output *\[\([0-9]*\):0\] *tx_out_valid;.*/\1/p' $(GATE_NETLIST) | head -1)
	channels=$$(( $${channels:-0} + 1 ))
	status=0
	for test in $(GATE_TESTS); do
	  module=$${test%%.*}
	  filter=$$( [ "$$test" = "$$module" ] || echo "$${test#*.}" )
	  out=$(GATE_OUT)/$$test && mkdir -p $$out
	  env COCOTB_TEST_MODULES=$$module $${filter:+COCOTB_TEST_FILTER=$$filter} COCOTB_TOPLEVEL=hdp_tb_gate \
	  COCOTB_RESULTS_FILE=$$out/results.xml COCOTB_RANDOM_SEED=$(SEED) HDP_RANDOM_CYCLES=$(or $(GATE_CYCLES),1000) \
	  PYTHONPATH=$(abspath dv/gate):$(abspath dv/top):$(abspath dv):$(abspath dv/model) PYGPI_PYTHON_BIN=$(VENV_PYTHON) \
	  GPI_USERS="$$($(VENV_PYTHON) -m cocotb_tools.config --libpython);$$($(VENV_PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
	  timeout $(or $(GATE_TIMEOUT),3600) $(POPPY) sim --top hdp_tb_gate -G NUM_CHANNELS=$$channels \
	    --timescale 1ns/1ps --seed $(SEED) -nospecify --cache $$out/cache \
	    -vpi $$($(VENV_PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) \
	    rtl/hdp_pkg.sv dv/gate/hdp_tb_gate.sv $(GATE_NETLIST) $(addprefix -v ,$(MACRO_FILES) $(GATE_CELLS)) \
	    > $$out/sim.log 2>&1 || { echo "gate-sim $$test: simulator exit $$?"; status=1; }
	  $(PYTHON) scripts/results_check.py $$out/results.xml "gate-sim $$test" || status=1
	done
	exit $$status

.PHONY: gate-sim

# MUTANT EQUIVALENCE
# scripts/mutants.py writes gold.f (the unit as designed) and gate.f (the unit with one line changed)
# into PROOF_DIR. The changed unit is synthesized and checked against the reference of the design
# from reset, with registers free, because a mutant may merge or drop state that the design keeps.
# The macros are boxes from their libraries. PROOF_DIR/verdict gets the exit code: 0 equal,
# 1 not equal, anything else no answer.
PROOF_WALL ?= 1200
PROOF_THREADS ?= 2

mutant-proof: flow-check
	@test -n "$(PROOF_DIR)" -a -n "$(PROOF_TOP)" || { echo "mutant-proof: PROOF_DIR and PROOF_TOP are needed"; exit 1; }
	dir=$$(realpath $(PROOF_DIR))
	rm -rf $$dir/inputs $$dir/verdict && mkdir -p $$dir/inputs
	libs="$(call orfs_value,1,LIB_FILES)"
	test -n "$$libs" || { echo "no libraries from syn/config.mk"; echo 5 > $$dir/verdict; exit 1; }
	lib_flags=$$(for lib in $$libs; do echo --lib $$lib; done)
	params="$(foreach p,$(PROOF_PARAMS),-G $(p))"
	$(GATESYN) ref --top $(PROOF_TOP) $$params $$lib_flags -o $$dir/inputs/ref.v \
	  --findings $$dir/inputs/ref.found -f $$dir/gold.f > $$dir/ref.log 2>&1 \
	  || { echo 4 > $$dir/verdict; tail -5 $$dir/ref.log; exit 1; }
	$(GATESYN) --top $(PROOF_TOP) $$params $$lib_flags --same-polarity --threads $(PROOF_THREADS) \
	  --stages $$dir/inputs/stages -o $$dir/inputs/net.v -f $$dir/gate.f > $$dir/synth.log 2>&1 \
	  || { echo 3 > $$dir/verdict; tail -5 $$dir/synth.log; exit 1; }
	{
	  echo "input_paths:"
	  echo "  - ['inputs/ref.v', 'inputs/ref.v.boxes']"
	  echo "  - ['inputs/net.v', 'inputs/ref.v.boxes']"
	  echo "verilog_design1_top: '$(PROOF_TOP)'"
	  echo "verilog_design2_top: '$(PROOF_TOP)'"
	  echo "liberty_files: [$$(echo $$libs | sed -e "s/\([^ ]*\)/'\1'/g" -e 's/ /, /g')]"
	  echo "mode: reset"
	  echo "reset: {rst_n: 0}"
	  echo "reset_cycles: 1"
	  echo "golden_x: free"
	  echo "coarse_cells: true"
	  echo "clock: ['clk']"
	  echo "hints: ['inputs/stages']"
	  echo "budget_wall_s: $(PROOF_WALL)"
	  echo "threads: $(PROOF_THREADS)"
	  echo "report_json: report.json"
	} > $$dir/job.yaml
	status=0
	cd $$dir && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?
	echo $$status > $$dir/verdict
	grep -m1 'Verdict:' eqcheck.log | sed 's/.*Verdict: //' || echo "no verdict (exit $$status)"

.PHONY: mutant-proof
