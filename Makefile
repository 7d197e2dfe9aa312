BUILD ?= build
PYTHON ?= python3
SEED ?= 1

include tools/tools.mk

RTL_F := rtl/imb.f
SMALL_F := rtl/imb_small.f
LINT_WAIVERS := rtl/imb_lint.vlt
VECTORS := $(BUILD)/vectors

.PHONY: all ci lint elab test model-test vectors sim-test mutants formal coverage synth compare clean
.PHONY: random-vectors random

all: lint elab test

ci: lint elab test coverage formal mutants

# lint of every shipped build
lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module imb_top
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(SMALL_F) --top-module imb_top
	slang --quiet -f $(RTL_F) --top imb_top
	slang --quiet -f $(SMALL_F) --top imb_top

# structural check of the full build
elab:
	$(ELAB_CMD) -f $(RTL_F)

# reference model checks, model vectors, then the testbench in both simulators
test: model-test vectors sim-test

model-test:
	$(PYTHON) -B -m pytest -q -p no:cacheprovider dv/model

vectors:
	mkdir -p $(VECTORS)
	$(PYTHON) -B dv/model/vectors.py $(VECTORS)

sim-test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/sim --vectors $(VECTORS) --seed $(SEED)

# planted faults of the units whose own tests pass
mutants: vectors
	$(PYTHON) -B dv/mutants/equivalence/prove.py --build $(BUILD)/equivalence
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --vectors $(VECTORS)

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
		--random-vectors $(RANDOM_VECTORS) --tests $(RANDOM_TESTS) --seed $(SEED) --timeout $(RANDOM_TIMEOUT)

# line and branch coverage of the RTL from the Verilator runs, the random regression included
COVERAGE_SIZES ?= small,full

coverage: vectors random-vectors
	$(PYTHON) dv/coverage_report.py --build $(BUILD)/coverage --vectors $(VECTORS) --seed $(SEED) --verilator-size $(COVERAGE_SIZES) \
		--random-vectors $(RANDOM_VECTORS) --timeout $(RANDOM_TIMEOUT)

# proofs at the reduced build; a failed, undecided or unreached result fails the target
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: $(FORMAL_PROOFS:%=formal-%)

formal: $(FORMAL_PROOFS:%=formal-%)

$(FORMAL_PROOFS:%=formal-%): formal-%: dv/formal/%.sby
	mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/$* $<

# full-size synthesis at the slow corner: netlist, area and the timing report of each kind of path
TIMING_SECTIONS := 'register to register' 'input to register' 'register to output' 'input to output'

synth:
	mkdir -p $(BUILD)/synth
	rm -f $(BUILD)/synth/timing.rpt
	$(SYNTH_CMD) -o $(BUILD)/synth/imb_top.v -f $(RTL_F) > $(BUILD)/synth/synth.log 2>&1 || (tail -n 20 $(BUILD)/synth/synth.log; exit 1)
	tail -n 40 $(BUILD)/synth/synth.log
	for section in $(TIMING_SECTIONS); do \
	  grep -qx "$$section" $(BUILD)/synth/timing.rpt || { echo "timing report: no section $$section"; exit 1; }; \
	done
	cat $(BUILD)/synth/timing.rpt

# fixed-point against floating-point comparison of the decoder
compare:
	mkdir -p $(BUILD)/compare
	$(PYTHON) -B dv/model/compare.py --out $(BUILD)/compare/compare.rst --extra

clean:
	rm -rf $(BUILD)
