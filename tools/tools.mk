# team tool commands; every other file names the step, not the tool

# structural elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top imb_top --rules chip --no-latches

# event-driven simulator: compile and run one test
IMB_SIM_CMD ?= poppy sim -f {filelist} --top tb_top --seed {seed} {plusargs}
export IMB_SIM_CMD

# random two-state start of the design for the random-initial-state test
IMB_SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module imb_top
export IMB_SIM_RANDOM_INIT

# synthesis
SYNTH_CMD = gatesyn
