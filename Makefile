BUILD ?= build
PYTHON ?= python3
SEED ?= 1

# top of make synth: the block, or one unit on its own with the unit constraints
SYNTH_TOP ?= imb_top
SYNTH_SDC ?= $(if $(filter imb_top,$(SYNTH_TOP)),syn/imb_top.sdc,syn/imb_unit.sdc)

include tools/tools.mk

RTL_F := rtl/imb.f
SMALL_F := rtl/imb_small.f
LINT_WAIVERS := rtl/imb_lint.vlt
VECTORS := $(BUILD)/vectors

# parallel runs of the test runners; empty leaves the choice to each runner
SIM_JOBS ?=
SIM_JOBS_OPTION = $(if $(SIM_JOBS),--jobs $(SIM_JOBS))

.PHONY: all ci header lint elab test model-test vectors sim-test mutants formal coverage synth compare clean
.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equivalence pnr-gates
.PHONY: random-vectors random

all: header lint elab test

# make coverage runs the Verilator tests, so make test leaves them out here
ci: TEST_SIM = sim
ci: header lint elab test coverage formal mutants

# lint of every build: full, layout and reduced
lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module imb_top
	verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/imb_layout.f --top-module imb_top
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(SMALL_F) --top-module imb_top
	slang --quiet -f $(RTL_F) --top imb_top
	slang --quiet -f rtl/imb_layout.f --top imb_top
	slang --quiet -f $(SMALL_F) --top imb_top

# the register header must build cleanly and agree with the OSD and erasure fields of the register map, the
# permutation slot router must connect exactly what the model's network says, and the network's unit test cases
# must be those the model writes
header:
	mkdir -p $(BUILD)
	$(CC) -std=c11 -Wall -Wextra -pedantic -Werror -o $(BUILD)/imb_regs_check sw/imb_regs_check.c
	$(CC) -std=c11 -Wall -Wextra -pedantic -Werror -o $(BUILD)/imb_dem_route_test sw/imb_dem_route.c \
		sw/imb_dem_route_test.c
	$(PYTHON) -B dv/model/benes.py --write $(BUILD)/dem_route_cases.txt
	$(BUILD)/imb_dem_route_test $(BUILD)/dem_route_cases.txt > $(BUILD)/dem_route_results.txt
	$(PYTHON) -B dv/model/benes.py --check $(BUILD)/dem_route_cases.txt $(BUILD)/dem_route_results.txt
	$(PYTHON) -B dv/unit/benes/benes_cases.py --check

# structural check of the full build
elab:
	$(ELAB_CMD) -f $(RTL_F)

# reference model checks, model vectors, then the testbench in both simulators. TEST_SIM=sim leaves out the
# Verilator runs, which CI takes from make coverage.
TEST_SIM ?= verilator,sim

test: model-test vectors sim-test

model-test:
	$(PYTHON) -B -m pytest -q -p no:cacheprovider dv/model

vectors:
	mkdir -p $(VECTORS)
	$(PYTHON) -B dv/model/vectors.py $(VECTORS)

sim-test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/sim --sim $(TEST_SIM) --vectors $(VECTORS) --seed $(SEED) \
		$(SIM_JOBS_OPTION)

# planted faults of the units whose own tests pass, after the equivalence proofs of the surviving rows
mutants: vectors
	$(PYTHON) -B dv/mutants/equivalence/prove.py --build $(BUILD)/equivalence
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --vectors $(VECTORS) $(SIM_JOBS_OPTION)

# random-geometry regression at full size, in Verilator; longer runs set more seeds or jobs
RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8
RANDOM_JOBS ?= 250
RANDOM_TIMEOUT ?= 3600
RANDOM_VECTORS := $(BUILD)/random_vectors
comma := ,
empty :=
space := $(empty) $(empty)
RANDOM_TESTS := $(subst $(space),$(comma),$(addprefix random_,$(strip $(RANDOM_SEEDS))))

random-vectors:
	mkdir -p $(RANDOM_VECTORS)
	$(PYTHON) -B dv/model/random_vectors.py $(RANDOM_VECTORS) --seeds "$(RANDOM_SEEDS)" --jobs $(RANDOM_JOBS)

# the same build folder and options as coverage, so the full-size model is built once
random: random-vectors
	$(PYTHON) dv/run_tests.py --build $(BUILD)/coverage --sim verilator --verilator-size full --coverage \
		--random-vectors $(RANDOM_VECTORS) --tests $(RANDOM_TESTS) --seed $(SEED) --timeout $(RANDOM_TIMEOUT) \
		$(SIM_JOBS_OPTION)

# line and branch coverage of the RTL from the Verilator runs, the random regression included
COVERAGE_SIZES ?= small,full

coverage: vectors random-vectors
	$(PYTHON) dv/coverage_report.py --build $(BUILD)/coverage --vectors $(VECTORS) --seed $(SEED) --verilator-size $(COVERAGE_SIZES) \
		--random-vectors $(RANDOM_VECTORS) --timeout $(RANDOM_TIMEOUT) $(SIM_JOBS_OPTION)

# proofs at the reduced build, one target per task (formal-FILE.TASK), and one per file that runs all its
# tasks; a failed, undecided or unreached result fails the target
FORMAL_FILES := $(basename $(notdir $(wildcard dv/formal/*.sby)))
formal_tasks = $(sort $(shell awk '/^\[/ { tasks = ($$0 == "[tasks]"); next } tasks { sub(/:.*/, ""); print }' $(1)))
FORMAL_TASKS := $(foreach file,$(FORMAL_FILES),$(addprefix $(file).,$(call formal_tasks,dv/formal/$(file).sby)))

# make -j starts the tasks in this order, the longest first
FORMAL_FIRST := latency_osd.prove_z3 core_order.order core_order_osd.progress core_order.progress_dem \
                core_order_osd.cover core_order_osd.bmc core_idle_osd.join osd.solved latency.prove_dem_z2 \
                latency.prove_dem_z4 latency_osd.prove_z2 core_order.progress core_idle_osd.idle core_order.bmc_dem \
                ingest_handoff.prove latency.prove_dem_z3 \
                latency_osd.cover_z3 latency.prove_z4 latency_osd.cover_z2 latency_osd.cover_z4 store_hold.prove \
                core_idle_osd.cover core_idle.prove latency.prove_z2 latency.prove_z3 osd.time_dem \
                converged.bmc_dem_z4 converged.bmc_dem_z3 converged_osd.bmc_z4 \
                converged_osd.bmc_z3 converged.bmc_z4 converged.cover_dem_z3 converged.bmc_dem_z2 converged.bmc_z3 \
                converged_osd.bmc_z2 prior.bmc_z4 prior.bmc_z3 prior.bmc_z2
FORMAL_ORDER := $(filter $(FORMAL_TASKS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_TASKS))

.PHONY: $(FORMAL_FILES:%=formal-%) $(FORMAL_TASKS:%=formal-%)

formal: $(FORMAL_ORDER:%=formal-%)

$(foreach file,$(FORMAL_FILES),$(eval formal-$(file): $(filter formal-$(file).%,$(FORMAL_ORDER:%=formal-%))))

# Each task runs in a folder of its own with its own status database. With a common prefix the tasks
# of one file share one database, and two of them started together can fail on it.
$(FORMAL_TASKS:%=formal-%): formal-%:
	mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/$(subst .,_,$*) dv/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*))

# longer proofs, outside ci for their run time
FORMAL_EXTRA := $(basename $(notdir $(wildcard dv/formal/extra/*.sby)))

.PHONY: formal-extra $(FORMAL_EXTRA:%=formal-extra-%)

formal-extra: $(FORMAL_EXTRA:%=formal-extra-%)

$(FORMAL_EXTRA:%=formal-extra-%): formal-extra-%: dv/formal/extra/%.sby
	mkdir -p $(BUILD)/formal-extra
	sby -f --prefix $(BUILD)/formal-extra/$* $<

# full-size synthesis at the slow corner: netlist, area and the timing report of each kind of path;
# SYNTH_TOP=imb_osd (or another unit) synthesizes that unit alone
TIMING_SECTIONS := 'register to register' 'input to register' 'register to output' 'input to output'

synth:
	mkdir -p $(BUILD)/synth
	rm -f $(BUILD)/synth/timing.rpt
	$(SYNTH_CMD) -o $(BUILD)/synth/$(SYNTH_TOP).v -f $(RTL_F) > $(BUILD)/synth/synth.log 2>&1 || (tail -n 20 $(BUILD)/synth/synth.log; exit 1)
	tail -n 40 $(BUILD)/synth/synth.log
	for section in $(TIMING_SECTIONS); do \
	  grep -qx "$$section" $(BUILD)/synth/timing.rpt || { echo "timing report: no section $$section"; exit 1; }; \
	done
	cat $(BUILD)/synth/timing.rpt

# layout build: synthesis, place and route, report checks, equivalence and gate-level replays
LAYOUT := $(abspath $(BUILD))/layout
LAYOUT_F := rtl/imb_layout.f
LAYOUT_NETLIST := $(LAYOUT)/synth/imb_top.v
LAYOUT_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk WORK_HOME=$(LAYOUT)/flow \
                   SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST)
LAYOUT_RESULTS = $(LAYOUT)/flow/results/ihp-sg13g2/imb_layout/base
LAYOUT_ROUTED = $(LAYOUT_RESULTS)/6_final.v
EQUIVALENCE := $(LAYOUT)/equivalence
IHP_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref
GATE_MODELS = $(IHP_CELLS)/sg13g2_stdcell/verilog/sg13g2_udp.v \
              $(IHP_CELLS)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
              $(IHP_CELLS)/sg13g2_sram/verilog/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
              $(IHP_CELLS)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
GATE_TEST ?= replay_random_hgp,replay_osd_layout,replay_osd_sliding,replay_osd_fail,replay_erasure_codes,replay_erasure_bins

pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-check
	$(MAKE) --no-print-directory pnr-equivalence
	$(MAKE) --no-print-directory pnr-gates

pnr-synth:
	rm -rf $(LAYOUT)/synth
	mkdir -p $(LAYOUT)/synth
	$(LAYOUT_SYNTH_CMD) --stages $(LAYOUT)/synth/stages -o $(LAYOUT_NETLIST) -f $(LAYOUT_F) \
	  > $(LAYOUT)/synth/synth.log 2>&1 || (tail -n 20 $(LAYOUT)/synth/synth.log; exit 1)
	tail -n 8 $(LAYOUT)/synth/synth.log

# stale reports must never be read, so the flow starts from an empty folder
pnr-layout:
	test -n "$(FLOW_HOME)" && test -n "$(PDK_ROOT)" && test -n "$(PNR_EXE)"
	test -s $(LAYOUT_NETLIST)
	rm -rf $(LAYOUT)/flow
	mkdir -p $(LAYOUT)/flow
	cd $(LAYOUT)/flow && $(PNR_FLOW_CMD) $(LAYOUT_FLOW_ARGS) > flow.log 2>&1 || (tail -n 40 flow.log; exit 1)

pnr-check:
	$(PYTHON) -B syn/layout/check_reports.py $(LAYOUT)/flow

# the checker refuses inputs in its working folder, so they go one folder below
pnr-equivalence:
	rm -rf $(EQUIVALENCE)
	mkdir -p $(EQUIVALENCE)/in
	cp $(LAYOUT_ROUTED) $(EQUIVALENCE)/in/net.v
	cp -r $(LAYOUT)/synth/stages $(EQUIVALENCE)/in/stages
	$(EQUIV_REF_CMD) --findings $(EQUIVALENCE)/in/findings.txt -o $(EQUIVALENCE)/in/ref.v -f $(LAYOUT_F) \
	  > $(EQUIVALENCE)/ref.log 2>&1 || (cat $(EQUIVALENCE)/ref.log; exit 1)
	libs=$$(printf "'%s', " $(SYNTH_LIBS)); sed -e "s|@LIBERTY@|$${libs%, }|" -e "s|@THREADS@|$(PNR_CORES)|" \
	  $(EQUIV_JOB) > $(EQUIVALENCE)/job.yaml
	cd $$(realpath $(EQUIVALENCE)) && $(EQUIV_CMD) job.yaml > run.log 2>&1; code=$$?; tail -n 20 run.log; exit $$code

# the synthesized and the routed netlist, each from an unknown state
pnr-gates: vectors
	mkdir -p $(LAYOUT)/gates
	for netlist in $(LAYOUT_NETLIST) $(LAYOUT_ROUTED); do \
	  name=$$(basename $$netlist .v); \
	  printf '%s\n' +define+IMB_LAYOUT +define+IMB_NETLIST +define+FUNCTIONAL rtl/imb_pkg.sv $$netlist $(GATE_MODELS) \
	    > $(LAYOUT)/gates/$$name.f; \
	  $(PYTHON) dv/run_tests.py --build $(LAYOUT)/gates/$$name --vectors $(VECTORS) --tests $(GATE_TEST) --sim sim \
	    --netlist $(LAYOUT)/gates/$$name.f --jobs 1 --timeout 3600 || exit 1; \
	done

# fixed-point against floating-point comparison of the decoder
compare:
	mkdir -p $(BUILD)/compare
	$(PYTHON) -B dv/model/compare.py --out $(BUILD)/compare/compare.rst --extra

clean:
	rm -rf $(BUILD)
