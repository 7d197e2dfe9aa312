# team tool commands; every other file names the step, not the tool

# structural elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top imb_top --rules chip --no-latches

# event-driven simulator: compile and run one test; the runner names the cache folder of compiled designs
IMB_SIM_CMD ?= poppy sim --cache {cache} --stop-after-errors 1 -f {filelist} --top {top} --seed {seed} {plusargs}
export IMB_SIM_CMD

# elaboration alone, the build check of a planted fault
IMB_SIM_ELAB_CMD ?= poppy elab -f {filelist} --top {top}
export IMB_SIM_ELAB_CMD

# an error or failed assertion of a running test, as the simulator reports it (a planted fault is killed only by a
# failure that follows the testbench's start line)
IMB_SIM_ERROR_PATTERN ?= ^ERROR: .*\n +Time: [0-9]+ +Scope:
export IMB_SIM_ERROR_PATTERN

# random two-state start of the design for the random-initial-state test
IMB_SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module imb_top
export IMB_SIM_RANDOM_INIT

# synthesis at the slow corner with the SRAM macros
IHP_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_LIBS = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
             $(IHP_REF)/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib
SYNTH_LEFS = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
             $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
             $(IHP_REF)/sg13g2_sram/lef/RM_IHPSG13_1P_64x64_c2_bm_bist.lef
# The script writes the netlist and, beside it, timing.rpt with the area and the worst path of each
# kind (register or input port to register or output port), results.rpt, estimate.rpt,
# timing_paths.rpt and timing_ends.rpt. The block run needs the estimate's path of each register kind.
SYNTH_THREADS ?= 4
SYNTH_TOP ?= imb_top
SYNTH_SDC ?= syn/imb_top.sdc
SYNTH_CMD = gatesyn tools/synth.tcl -top $(SYNTH_TOP) $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS)) \
            -sdc $(SYNTH_SDC) -define IMB_SRAM_MACROS -threads $(SYNTH_THREADS) \
            -require_estimate $(if $(filter imb_top,$(SYNTH_TOP)),1,0)

# layout build: synthesis for the layout flow, with the stage files that guide the equivalence checker
PNR_CORES ?= 5
LAYOUT_SYNTH_CMD = gatesyn --top imb_top $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --lef ,$(SYNTH_LEFS)) \
                   --sdc syn/imb_top.sdc -D IMB_SRAM_MACROS --same-polarity --threads $(PNR_CORES)

# place and route: the stock OpenROAD flow, run by laypnr, with its wiring check after routing
PNR_EXE = $(shell command -v laypnr)
PNR_FLOW_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
               POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/wiring_check.tcl

# equivalence of the routed netlist against the RTL, macros compared at their pins
EQUIV_REF_CMD = gatesyn ref --top imb_top $(addprefix --lib ,$(SYNTH_LIBS)) -D IMB_SRAM_MACROS
EQUIV_JOB = tools/equivalence.yaml
EQUIV_CMD = eqcheck --config

# gate-level runs: the kit's cell models without their timing
IMB_SIM_NETLIST_OPTIONS ?= -nospecify
export IMB_SIM_NETLIST_OPTIONS
