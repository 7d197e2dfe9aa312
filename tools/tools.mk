# team tool commands; every other file names the step, not the tool

# structural elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top imb_top --rules chip --no-latches

# event-driven simulator: compile and run one test
IMB_SIM_CMD ?= poppy sim -f {filelist} --top tb_top --seed {seed} {plusargs}
export IMB_SIM_CMD

# synthesis
SYNTH_CMD = gatesyn
