# Tool commands of the flow. Everything that names the simulator or the
# synthesis tool lives here.

SIM_SEED ?= 1
SIM = poppy sim --seed $(SIM_SEED) --stop-after-errors 20 -F {filelist} --top {top}
# registers of the design start from random two-state values
SIM_RANDOM_INIT = poppy sim --seed $(SIM_SEED) --stop-after-errors 20 --two-state=random:$(SIM_SEED) \
	--two-state-module fg_doa -F {filelist} --top {top}

# elab_run TOP FILELIST: whole-design read that refuses latches,
# combinational loops, undriven and multiply driven nets
elab_run = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
