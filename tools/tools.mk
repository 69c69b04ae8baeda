# Commands of the team's own tools. The Makefile includes this file and names no tool itself.

# SIMULATOR
SIM_VERSION   := $(shell poppy --version 2>/dev/null | head -1)
# sim_run(filelist, top, seed, random-state module, log, extra)
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) +seed=$(3) $(6) > $(5) 2>&1
SIM_RUN_CMD   := poppy sim

# SYNTHESIS LINT OF THE WHOLE DESIGN
# elab_run(filelist, top, parameters, log)
elab_run = gatesyn lint --top $(2) --rules chip --no-latches --check-all $(3) -f $(1) > $(4) 2>&1

# SYNTHESIS
SYNTH_VERSION := $(shell gatesyn --version 2>/dev/null | head -1)

# TOP-LEVEL SIMULATION TEMPLATE (fields filled in by the test runner)
SIM_TOP := poppy sim -f {filelist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module gv_venc_top {plusargs}
