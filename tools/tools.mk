# Commands of the team's own tools. The Makefile includes this file and names no tool itself.

# COMMANDS THAT CI NEEDS ON PATH
TOOL_COMMANDS := poppy gatesyn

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
# A mutant can make a checker fail in every cycle, so its top-level run ends at the 50th error
SIM_TOP_MUTANT := $(SIM_TOP) --stop-after-errors 50

# SYNTHESIS AT THE SLOW CORNER
# The RAM wrappers build their macro grids under GV_RAM_MACROS. The macro models
# are read after the cells, because the first Liberty file sets the time unit.
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW    := $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS     = $(ASAP7_SLOW) $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))
# Synthesis aims at 0.9 of the clock period and reports slack against the full period. Without an aim
# the tool spends any spare time on area, which leaves no margin for layout. The unit layouts take
# the same aim from here.
SYNTH_AIM := 0.9
# synth_run(filelist, top, parameters, netlist, stat, log, extra)
synth_run = gatesyn --top $(2) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/constraints.sdc --same-polarity --figures 'aim $(SYNTH_AIM)' --threads $(JOBS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' -D GV_RAM_MACROS $(7) $(3) -f $(1) -o $(4) --stat $(5) > $(6) 2>&1
# synth_summary(log): the cell count, area and slack, and the worst path
synth_summary = grep -E "FLOW-040|FLOW-046" $(1)

# GATE-LEVEL SIMULATION
# Cell models run without their timing, and both runs start the netlist from
# unknown values. GLS_TOP_RANDOM starts every flop of the cell models from a
# value drawn from the seed instead. The two-state trial is not used on the
# netlist, because it had not started the testbench after 8 minutes.
# gls_run(filelist, top, log)
gls_run = poppy sim -f $(1) --top $(2) -nospecify > $(3) 2>&1
GLS_TOP        := poppy sim -f {filelist} --top {top} --seed {seed} -nospecify {plusargs}
# A dump of the design takes its arrays as well (the unknown report of make gls_reset_rtl)
GLS_DUMP_ARRAYS := +vcd_arrays
GLS_TOP_RANDOM := poppy sim -f {filelist} --top {top} --seed {seed} -initreg random:{seed} -nospecify {plusargs}

# TOP-LEVEL RTL FROM UNKNOWN VALUES
# SIM_TOP without the random two-state start, so every register without a reset and every RAM word
# stays unknown until it is written
RTL_UNKNOWN_TOP := poppy sim -f {filelist} --top {top} --seed {seed} {plusargs}

# LAYOUT OF ONE UNIT: synthesis, the router under OpenROAD-flow-scripts, DRC of the final database, equivalence
# pnr_run(unit, top, filelist, build dir, utilization, parameters, log)
pnr_run = NUM_CORES=2 SYNTH_AIM=$(SYNTH_AIM) tools/pnr_unit.sh $(1) $(2) $(3) $(4) $(5) $(6) > $(7) 2>&1
