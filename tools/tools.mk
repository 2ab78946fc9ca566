# Tool commands of the flow. Everything that names the simulator or the
# synthesis tool lives here.

SIM_SEED ?= 1
# One thread each, because the runners start one simulation per core.
SIM_THREADS = --threads 1 --build-threads 1
SIM = poppy sim --seed $(SIM_SEED) --stop-after-errors 20 $(SIM_THREADS) -F {filelist} --top {top}
# registers of the design start from random two-state values
SIM_RANDOM_INIT = poppy sim --seed $(SIM_SEED) --stop-after-errors 20 $(SIM_THREADS) \
	--two-state=random:$(SIM_SEED) --two-state-module fg_doa -F {filelist} --top {top}
# Words that keep a compile in the folder {build}, where the next test of the
# same top and options finds it. The simulator checks the sources and options
# against it, and recompiles what has changed.
SIM_SHARED = --cache {build}

# elab_run TOP FILELIST: whole-design read that refuses latches,
# combinational loops, undriven and multiply driven nets
elab_run = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
