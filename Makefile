# Guapore-VENC build and test entry points
include tools/tools.mk

BUILD      := build
SEED       ?= 1
JOBS       ?= $(shell nproc)

# SHIPPED BUILDS: name, file list, parameters
BUILDS          := default intra single
FLIST_default   := rtl/gv_venc.f
FLIST_intra     := rtl/gv_venc_intra.f
FLIST_single    := rtl/gv_venc.f
PARAMS_default  := -GNUM_STREAMS=16 -GINTER_ENABLE=1
PARAMS_intra    := -GNUM_STREAMS=16 -GINTER_ENABLE=0
PARAMS_single   := -GNUM_STREAMS=1 -GINTER_ENABLE=1

# UNIT TESTS: directory under dv/unit and the module that starts from random state
UNIT_TESTS := $(notdir $(patsubst %/test.f,%,$(wildcard dv/unit/*/test.f)))
DUT_rate   := gv_rate
DUT_tq     := gv_tq
DUT_intra  := gv_intra
DUT_ctrl   := gv_ctrl
DUT_rc     := gv_rc
DUT_bsw    := gv_bsw
DUT_odma   := gv_odma
DUT_wrarb  := gv_axi_wr_arb
DUT_fetch  := gv_fetch
DUT_dbf    := gv_dbf
DUT_ime    := gv_ime
DUT_fme    := gv_fme
DUT_interp := gv_interp_luma
DUT_md     := gv_md
DUT_tables := gv_dbf_tab

# UNIT TEST VARIANTS: the same testbench on the intra-only build
UNIT_VARIANTS    := fetch_intra md_intra ctrl_single
VDIR_fetch_intra := fetch
VARGS_fetch_intra := -G INTER=0
VDIR_md_intra    := md
VARGS_md_intra   := -G INTER_ENABLE=0
VDIR_ctrl_single := ctrl
VARGS_ctrl_single := +define+GV_TB_SINGLE
unit_dir = $(or $(VDIR_$(1)),$(1))

# TOP-LEVEL TESTS
TOP_TESTS  ?=

.PHONY: all ci lint elab test unit top known model mutants synth throughput formal coverage clean
all: lint test elab

# CONTINUOUS INTEGRATION: every check runs, then one summary line
ci:
	@rm -rf $(BUILD)/ci ; mkdir -p $(BUILD)/ci
	@for t in lint elab unit model top known mutants formal coverage ; do \
	  if $(MAKE) --no-print-directory $$t > $(BUILD)/ci/$$t.log 2>&1 ; then echo "PASS $$t" ; echo $$t >> $(BUILD)/ci/passed ; \
	  else echo "FAIL $$t" ; tail -40 $(BUILD)/ci/$$t.log ; echo $$t >> $(BUILD)/ci/failed ; fi ; \
	done
	@p=$$(cat $(BUILD)/ci/passed 2>/dev/null | wc -l) ; f=$$(cat $(BUILD)/ci/failed 2>/dev/null | wc -l) ; \
	echo "$$p passed, $$f failed" ; test $$f -eq 0

# LINT
lint: $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).verilator $(BUILD)/lint/$(b).slang)

$(BUILD)/lint/%.verilator: FORCE
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -Irtl/include -f $(FLIST_$*) --top-module gv_venc_top $(PARAMS_$*) > $@.log 2>&1 || (cat $@.log; exit 1)
	@touch $@

$(BUILD)/lint/%.slang: FORCE
	@mkdir -p $(dir $@)
	slang -Irtl/include -f $(FLIST_$*) --top gv_venc_top $(PARAMS_$*) --error-limit=50 > $@.log 2>&1 || (cat $@.log; exit 1)
	@if grep -q ": warning:" $@.log; then cat $@.log; exit 1; fi
	@touch $@

# SYNTHESIS LINT OF EACH BUILD
elab: $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok)

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_run,$(FLIST_$*),gv_venc_top,$(subst -G,-G ,$(PARAMS_$*)),$(BUILD)/elab/$*.log) || (cat $(BUILD)/elab/$*.log; exit 1)
	@touch $@

# TESTS
test: unit top

UNIT_RUNS := $(UNIT_TESTS) $(filter $(addsuffix _%,$(UNIT_TESTS)),$(UNIT_VARIANTS))

unit: $(foreach u,$(UNIT_RUNS),$(BUILD)/unit/$(u).ok)
	@echo "$(words $(UNIT_RUNS)) unit tests passed"

$(BUILD)/unit/%.ok: FORCE
	@mkdir -p $(BUILD)/unit
	@rm -f $@
	@$(call sim_run,dv/unit/$(call unit_dir,$*)/test.f,tb_$(call unit_dir,$*),$(SEED),$(DUT_$(call unit_dir,$*)),$(BUILD)/unit/$*.log,$(VARGS_$*)) ; rc=$$? ; \
	if [ $$rc -eq 0 ] && grep -q "^PASS tb_$(call unit_dir,$*)" $(BUILD)/unit/$*.log ; then echo "PASS unit $*" ; touch $@ ; \
	else echo "FAIL unit $* (exit $$rc, log $(BUILD)/unit/$*.log)" ; tail -20 $(BUILD)/unit/$*.log ; exit 1 ; fi

top:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite regression --jobs $(JOBS) --build-dir $(BUILD)/top

# Known-issue tests: run and reported, failing only when one cannot build or start
known:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite known --jobs $(JOBS) --build-dir $(BUILD)/known

# THROUGHPUT: one 1080p IDR and P frame under the throughput memory profile (outside CI)
throughput:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test tp_1080p --build-dir $(BUILD)/throughput

# FORMAL PROOFS
formal:
	FORMAL_BUILD=$(abspath $(BUILD))/formal dv/formal/run.sh

# REFERENCE MODEL: builds and runs its own self-tests
model:
	BUILD_DIR=$(BUILD)/model dv/model/tests/run_model_tests.sh

# MUTANTS of the units whose own tests pass
MUTANT_UNITS ?= ctrl rc odma wrarb fetch dbf bsw tq rate intra ime fme interp md
mutants:
	SIM_RUN="$(SIM_RUN_CMD)" python3 dv/mutants/run.py --build $(BUILD)/mutants --units "$(MUTANT_UNITS)"

# COVERAGE: unit tests and the regression suite again in Verilator, from random state with assertions on.
# The reference model is compiled into every top-level test, so that one build serves them all.
COV        := $(BUILD)/coverage
VL_SIM     := python3 dv/scripts/vl_sim.py --build-dir $(COV)/verilator
VL_TOP     := $(VL_SIM) --build-jobs $(JOBS) --filelist {filelist} --top {top} --seed {seed} --coverage-by-outdir -- {plusargs}
VLARGS_fetch_intra := --vflag=-GINTER=0
VLARGS_md_intra    := --vflag=-GINTER_ENABLE=0
VLARGS_ctrl_single := --vflag=+define+GV_TB_SINGLE
COV_TOP_TESTS = $(shell python3 dv/scripts/run_top.py --list regression)
COV_TOP_DATA  = $(foreach t,$(COV_TOP_TESTS),$(COV)/top/$(t)_s$(SEED)/coverage.dat)
comma := ,
cov_units = $(subst $(eval) ,$(comma),$(foreach u,$(1),$(COV)/unit/$(u).dat))
# The control unit's testbench hangs in Verilator (a known issue), so it and its single-stream
# variant stay out, and with them the only run of the single-stream build.
COV_UNIT_KNOWN    := ctrl ctrl_single
COV_UNIT_RUNS     := $(filter-out $(COV_UNIT_KNOWN),$(UNIT_RUNS))
# unit runs per build: the intra-only build takes the intra variants and has no top-level test yet, so
# its figures are printed without failing the run while the control unit has no data
COV_UNITS_default := $(filter-out $(COV_UNIT_KNOWN),$(UNIT_TESTS))
COV_UNITS_intra   := $(filter-out fetch md ime fme interp $(COV_UNIT_KNOWN),$(UNIT_TESTS)) fetch_intra md_intra

coverage: $(foreach u,$(COV_UNIT_RUNS),$(COV)/unit/$(u).dat)
	SIM_RUN='$(VL_TOP)' python3 dv/scripts/run_top.py --suite regression --model-build --jobs $(JOBS) --build-dir $(COV)/top
	python3 dv/scripts/coverage.py --out $(COV)/report \
	  --build 'default=$(FLIST_default)=$(call cov_units,$(COV_UNITS_default)),$(subst $(eval) ,$(comma),$(COV_TOP_DATA))' \
	  --build 'intra=$(FLIST_intra)=$(call cov_units,$(COV_UNITS_intra))' --report-only intra \
	  --cover-data $(COV_TOP_DATA)

$(COV)/unit/%.dat: FORCE
	@mkdir -p $(COV)/unit
	@rm -f $@
	@$(VL_SIM) --filelist dv/unit/$(call unit_dir,$*)/test.f --top tb_$(call unit_dir,$*) --seed $(SEED) \
	  --coverage $@ $(VLARGS_$*) -- +seed=$(SEED) > $(COV)/unit/$*.log 2>&1 ; rc=$$? ; \
	if [ $$rc -eq 0 ] && grep -q "^PASS tb_$(call unit_dir,$*)" $(COV)/unit/$*.log && [ -f $@ ] ; then echo "PASS unit $* (Verilator)" ; \
	else echo "FAIL unit $* in Verilator (exit $$rc, log $(COV)/unit/$*.log)" ; tail -20 $(COV)/unit/$*.log ; rm -f $@ ; exit 1 ; fi

# SYNTHESIS OF THE DEFAULT BUILD AT THE SLOW CORNER (outside CI)
synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,rtl/gv_venc.f,--mem-max-bits 8192,$(BUILD)/synth/gv_venc_top.v,$(BUILD)/synth/stat.txt,$(BUILD)/synth/synth.log) || (tail -20 $(BUILD)/synth/synth.log; exit 1)
	@grep -E "FLOW-040|FLOW-046" $(BUILD)/synth/synth.log

FORCE:

clean:
	rm -rf $(BUILD)
