# team tool commands; every other file names the step, not the tool

# structural elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top imb_top --rules chip --no-latches

# event-driven simulator: compile and run one test
IMB_SIM_CMD ?= poppy sim -f {filelist} --top {top} --seed {seed} {plusargs}
export IMB_SIM_CMD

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
# The script writes the netlist and, beside it, timing.rpt with the worst path of each kind
# (register or input port to register or output port), estimate.rpt and timing_paths.rpt.
SYNTH_THREADS ?= 4
SYNTH_CMD = gatesyn tools/synth.tcl -top imb_top $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS)) \
            -sdc syn/imb_top.sdc -define IMB_SRAM_MACROS -threads $(SYNTH_THREADS)
