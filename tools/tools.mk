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

# SYNTHESIS OF THE WHOLE DESIGN AT THE SLOW CORNER
# RAM wrappers stay black boxes: the memories are macros in the layout.
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW    := $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
# synth_run(filelist, parameters, netlist, stat, log)
synth_run = gatesyn --top gv_venc_top $(addprefix --lib ,$(ASAP7_SLOW)) --sdc syn/constraints.sdc --same-polarity --threads $(JOBS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --blackbox gv_ram_1p --blackbox gv_ram_1r1w $(2) -f $(1) -o $(3) --stat $(4) > $(5) 2>&1
