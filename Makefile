# Guapore-VENC build and test entry points
include tools/tools.mk
include syn/macros.mk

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
DUT_ram    := gv_ram_1r1w
DUT_tables := gv_dbf_tab
DUT_cabac  := gv_bsw_cabac
DUT_cabacbins := gv_bsw_cabac_bins
DUT_cabacrate := gv_rate_cabac

# UNIT TEST VARIANTS: the same testbench with other parameters or defines
UNIT_VARIANTS    := fetch_intra md_intra md_kill_chroma md_kill_i4 md_kill_inter ctrl_single bsw_worst bsw_worst_cavlc \
                    bsw_worst_dense bsw_worst_mix ram_macro
VDIR_fetch_intra := fetch
VARGS_fetch_intra := -G INTER=0
VDIR_md_intra    := md
VARGS_md_intra   := -G INTER_ENABLE=0
VDIR_md_kill_chroma  := md
VARGS_md_kill_chroma := +define+GV_TB_KILL_FIRST=0
VDIR_md_kill_i4      := md
VARGS_md_kill_i4     := +define+GV_TB_KILL_FIRST=2
VDIR_md_kill_inter   := md
VARGS_md_kill_inter  := +define+GV_TB_KILL_FIRST=3
VDIR_ctrl_single := ctrl
VARGS_ctrl_single := +define+GV_TB_SINGLE
VDIR_bsw_worst   := bsw
VARGS_bsw_worst  := +define+GV_TB_WORST
VDIR_bsw_worst_cavlc  := bsw
VARGS_bsw_worst_cavlc := +define+GV_TB_WORST +define+GV_TB_WORST_CAVLC
VDIR_bsw_worst_dense  := bsw
VARGS_bsw_worst_dense := +define+GV_TB_WORST +define+GV_TB_WORST_DENSE
VDIR_bsw_worst_mix    := bsw
VARGS_bsw_worst_mix   := +define+GV_TB_WORST +define+GV_TB_WORST_MIX
VDIR_ram_macro   := ram
VARGS_ram_macro  := +define+GV_RAM_MACROS
unit_dir = $(or $(VDIR_$(1)),$(1))

# TOP-LEVEL TESTS
TOP_TESTS  ?=

.PHONY: all ci signoff lint elab test unit top known top_times model cabac-rules mutants synth synth_units coverage_cabac coverage_cabacbins gls gls_reset gls_reset_rtl pnr pnr_table throughput reconf_seeds reset_seeds rtl_unknown kill_seeds formal coverage rate rate-model rate-unseen rate-unseen-model rate-bugs pruning clean rate-new rate-new-model rate-new-targets rate-reach ci_tools
all: lint test elab

# CONTINUOUS INTEGRATION AND SIGNOFF
# Each runs its steps side by side in make's job slots, the longest first, then prints each step's
# result, wall and processor time, the result line of the steps that have one, and one summary line.
CI_STEPS      := lint elab unit model top known mutants formal
CI_ORDER      := top formal mutants lint known unit model elab
SIGNOFF_STEPS := coverage
SIGNOFF_ORDER := coverage

# The line of a step's log that the report repeats
RESULT_top     := ^[0-9]+ passed, [0-9]+ failed
RESULT_known   := ^known issues:
RESULT_mutants := ^mutants:
RESULT_formal  := ^proof tasks:

ci:
	+@$(call run_steps,ci,$(CI_STEPS),$(CI_ORDER))

# The commands of tools/ that the steps run, for the tool check of .ci/run
ci_tools:
	@echo $(TOOL_COMMANDS)

signoff:
	+@$(call run_steps,signoff,$(SIGNOFF_STEPS),$(SIGNOFF_ORDER))

# run_steps(group, steps, start order)
define run_steps
rm -rf $(BUILD)/$(1) ; mkdir -p $(BUILD)/$(1) ; date +%s > $(BUILD)/$(1)/start ; \
$(MAKE) --no-print-directory -k $(foreach t,$(3),$(BUILD)/$(1)/$(t).step) ; \
for t in $(2) ; do grep -qx $$t $(BUILD)/$(1)/passed 2>/dev/null || { echo "FAIL $$t" ; tail -40 $(BUILD)/$(1)/$$t.log ; } ; done ; \
echo "Step times, side by side (wall and processor seconds):" ; \
for t in $(2) ; do printf "  %-9s %s\n" $$t "$$(sed -n "s/^$$t //p" $(BUILD)/$(1)/times)" ; done ; \
printf "  %-9s %6d %7d\n" all $$(( $$(date +%s) - $$(cat $(BUILD)/$(1)/start) )) \
  $$(awk '{ cpu += $$3 } END { print cpu + 0 }' $(BUILD)/$(1)/times) ; \
$(if $(strip $(foreach t,$(2),$(RESULT_$(t)))),echo "Step results:" ;) \
$(foreach t,$(2),$(if $(RESULT_$(t)),printf "  %-9s %s\n" $(t) "$$(grep -E '$(RESULT_$(t))' $(BUILD)/$(1)/$(t).log | tail -1)" ;)) \
p=$$(for t in $(2) ; do grep -x $$t $(BUILD)/$(1)/passed ; done 2>/dev/null | wc -l) ; f=$$(( $(words $(2)) - p )) ; \
echo "$$p passed, $$f failed" ; test $$f -eq 0
endef

# Processor seconds of everything a recipe's shell has run, from the output of the times builtin.
# The builtin must write to a file, because in a command substitution it would count a subshell.
cpu_seconds = awk 'END { split($$1, u, "m") ; split($$2, s, "m") ; printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(1)

# A step that does not finish with its make target passing is a failure, whatever the reason.
$(BUILD)/%.step: FORCE
	@start=$$(date +%s) ; \
	if $(MAKE) --no-print-directory -S $(*F) > $(@D)/$(*F).log 2>&1 ; then echo $(*F) >> $(@D)/passed ; r=PASS ; else r=FAIL ; fi ; \
	times > $(@D)/$(*F).cpu ; wall=$$(( $$(date +%s) - start )) ; cpu=$$($(call cpu_seconds,$(@D)/$(*F).cpu)) ; \
	printf "%6d %7d\n" $$wall $$cpu | sed "s/^/$(*F) /" >> $(@D)/times ; echo "$$r $(*F) ($$wall s)"

# LINT
lint: $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).verilator $(BUILD)/lint/$(b).slang) \
      $(BUILD)/lint/cabac.verilator $(BUILD)/lint/cabac.slang \
      $(BUILD)/lint/cabacbins.verilator $(BUILD)/lint/cabacbins.slang \
      $(BUILD)/lint/cabacrate.verilator $(BUILD)/lint/cabacrate.slang

$(BUILD)/lint/%.verilator: FORCE
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -Irtl/include -f $(FLIST_$*) --top-module gv_venc_top $(PARAMS_$*) > $@.log 2>&1 || (cat $@.log; exit 1)
	@touch $@

$(BUILD)/lint/%.slang: FORCE
	@mkdir -p $(dir $@)
	slang -Irtl/include -f $(FLIST_$*) --top gv_venc_top $(PARAMS_$*) --error-limit=50 > $@.log 2>&1 || (cat $@.log; exit 1)
	@if grep -q ": warning:" $@.log; then cat $@.log; exit 1; fi
	@touch $@

# The CABAC coder, which the writer does not instantiate yet, on its own
CABAC_FLIST := rtl/bsw/gv_bsw_cabac.f

$(BUILD)/lint/cabac.verilator: FORCE
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -f $(CABAC_FLIST) --top-module gv_bsw_cabac > $@.log 2>&1 || (cat $@.log; exit 1)
	@touch $@

$(BUILD)/lint/cabac.slang: FORCE
	@mkdir -p $(dir $@)
	slang -f $(CABAC_FLIST) --top gv_bsw_cabac --error-limit=50 > $@.log 2>&1 || (cat $@.log; exit 1)
	@if grep -q ": warning:" $@.log; then cat $@.log; exit 1; fi
	@touch $@

# The CABAC binarizer, which the writer does not instantiate yet, on its own
CABACBINS_FLIST := rtl/bsw/gv_bsw_cabac_bins.f

$(BUILD)/lint/cabacbins.verilator: FORCE
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -f $(CABACBINS_FLIST) --top-module gv_bsw_cabac_bins > $@.log 2>&1 || (cat $@.log; exit 1)
	@touch $@

$(BUILD)/lint/cabacbins.slang: FORCE
	@mkdir -p $(dir $@)
	slang -f $(CABACBINS_FLIST) --top gv_bsw_cabac_bins --error-limit=50 > $@.log 2>&1 || (cat $@.log; exit 1)
	@if grep -q ": warning:" $@.log; then cat $@.log; exit 1; fi
	@touch $@

# The CABAC rate lane, which mode decision does not instantiate yet, on its own
CABACRATE_FLIST := rtl/md/gv_rate_cabac.f

$(BUILD)/lint/cabacrate.verilator: FORCE
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall -f $(CABACRATE_FLIST) --top-module gv_rate_cabac > $@.log 2>&1 || (cat $@.log; exit 1)
	@touch $@

$(BUILD)/lint/cabacrate.slang: FORCE
	@mkdir -p $(dir $@)
	slang -f $(CABACRATE_FLIST) --top gv_rate_cabac --error-limit=50 > $@.log 2>&1 || (cat $@.log; exit 1)
	@if grep -q ": warning:" $@.log; then cat $@.log; exit 1; fi
	@touch $@

# SYNTHESIS LINT OF EACH BUILD
elab: $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok) $(BUILD)/elab/macros.ok $(BUILD)/elab/cabac.ok \
      $(BUILD)/elab/cabacbins.ok $(BUILD)/elab/cabacrate.ok

$(BUILD)/elab/cabacbins.ok: FORCE
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(CABACBINS_FLIST),gv_bsw_cabac_bins,,$(BUILD)/elab/cabacbins.log) || (cat $(BUILD)/elab/cabacbins.log; exit 1)
	@touch $@

$(BUILD)/elab/cabac.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_run,$(CABAC_FLIST),gv_bsw_cabac,,$(BUILD)/elab/cabac.log) || (cat $(BUILD)/elab/cabac.log; exit 1)
	@touch $@

$(BUILD)/elab/cabacrate.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_run,$(CABACRATE_FLIST),gv_rate_cabac,,$(BUILD)/elab/cabacrate.log) || (cat $(BUILD)/elab/cabacrate.log; exit 1)
	@touch $@

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(dir $@)
	$(call elab_run,$(FLIST_$*),gv_venc_top,$(subst -G,-G ,$(PARAMS_$*)),$(BUILD)/elab/$*.log) || (cat $(BUILD)/elab/$*.log; exit 1)
	@touch $@

# The default build with its RAM wrappers built as macro grids, the macros taken from their
# simulation models
FLIST_macros  := $(BUILD)/elab/macros.f
PARAMS_macros := $(PARAMS_default)
$(BUILD)/elab/macros.f: FORCE
	@mkdir -p $(dir $@)
	@printf "%s\n" +define+GV_RAM_MACROS "-f rtl/gv_venc.f" $(addprefix dv/gls/,$(addsuffix .v,$(RAM_MACROS))) > $@

$(BUILD)/elab/macros.ok: $(BUILD)/elab/macros.f

# TESTS
test: unit top

UNIT_RUNS := $(UNIT_TESTS) $(filter $(addsuffix _%,$(UNIT_TESTS)),$(UNIT_VARIANTS))

unit: $(foreach u,$(UNIT_RUNS),$(BUILD)/unit/$(u).ok)
	@echo "Unit runs by processor time (wall and processor seconds):"
	@sort -k3,3nr $(foreach u,$(UNIT_RUNS),$(BUILD)/unit/$(u).time) | awk '{ printf "  %-20s %6d %7d\n", $$1, $$2, $$3 }'
	@echo "$(words $(UNIT_RUNS)) unit tests passed"

$(BUILD)/unit/%.ok: FORCE
	@mkdir -p $(BUILD)/unit
	@rm -f $@ $(BUILD)/unit/$*.time
	@start=$$(date +%s) ; \
	$(call sim_run,dv/unit/$(call unit_dir,$*)/test.f,tb_$(call unit_dir,$*),$(SEED),$(DUT_$(call unit_dir,$*)),$(BUILD)/unit/$*.log,$(VARGS_$*)) ; rc=$$? ; \
	times > $(BUILD)/unit/$*.cpu ; echo "$* $$(( $$(date +%s) - start )) $$($(call cpu_seconds,$(BUILD)/unit/$*.cpu))" > $(BUILD)/unit/$*.time ; \
	if [ $$rc -eq 0 ] && grep -q "^PASS tb_$(call unit_dir,$*)" $(BUILD)/unit/$*.log ; then echo "PASS unit $*" ; touch $@ ; \
	else echo "FAIL unit $* (exit $$rc, log $(BUILD)/unit/$*.log)" ; tail -20 $(BUILD)/unit/$*.log ; exit 1 ; fi

top:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite regression --jobs $(JOBS) --build-dir $(BUILD)/top

# Known-issue tests: run and reported, failing only when one cannot build or start
known:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite known --jobs $(JOBS) --build-dir $(BUILD)/known

# Both suites again, writing each run's processor time into dv/tests/top_times.txt, from which the
# runner starts the longest runs first
top_times:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite regression --jobs $(JOBS) --build-dir $(BUILD)/top --record-times
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --suite known --jobs $(JOBS) --build-dir $(BUILD)/known --record-times

# THROUGHPUT: one 1080p IDR and P frame, then P frames of 16 streams at 320x240, under the
# throughput memory profile (outside CI)
throughput:
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test tp_1080p --build-dir $(BUILD)/throughput
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test tp_streams16 --build-dir $(BUILD)/throughput

# RANDOM RECONFIGURATION over more seeds than the regression suite holds (outside CI)
RECONF_SEEDS ?= $(shell seq 1 20)
reconf_seeds:
	@rm -f $(BUILD)/reconf/failed ; mkdir -p $(BUILD)/reconf
	@echo $(RECONF_SEEDS) | tr ' ' '\n' | xargs -P $(JOBS) -I{} sh -c \
	  "SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test reconf_random --model --seed {} --build-dir $(BUILD)/reconf > $(BUILD)/reconf/seed{}.log 2>&1 && echo 'PASS seed {}' || { echo 'FAIL seed {}, log $(BUILD)/reconf/seed{}.log' ; echo {} >> $(BUILD)/reconf/failed ; }"
	@f=$$(cat $(BUILD)/reconf/failed 2>/dev/null | wc -l) ; echo "$$(( $(words $(RECONF_SEEDS)) - f )) passed, $$f failed" ; test $$f -eq 0

# BLOCK RESETS over more seeds, in both simulators (outside CI). reconf_reset is the random
# schedule with one block reset in every run. The runs go RESET_JOBS at a time, each in a folder
# of its own, seed by seed. The first Verilator run builds the model that the others wait for, so
# it starts first, and the time limit of a run covers that build.
RESET_SEEDS ?= $(shell seq 1 20)
RESET_TESTS ?= e2e_reset e2e_reset_busy reconf_reset
RESET_JOBS  ?= 3
RESET_DIR   := $(BUILD)/reset_seeds
VL_RUN      := python3 dv/scripts/vl_sim.py --build-dir $(RESET_DIR)/build --build-jobs 2 --filelist {filelist} --top {top} --seed {seed} -- {plusargs}
RESET_SIM_sim       = $(SIM_TOP)
RESET_SIM_verilator = $(VL_RUN)
RESET_TIMEOUT ?= 7200
reset_runs   = $(foreach s,$(RESET_SEEDS),$(foreach t,$(RESET_TESTS),$(foreach r,$(1),$(RESET_DIR)/$(r)/$(t)_s$(s).ok)))
RESET_VL_ONE := $(firstword $(call reset_runs,verilator))
RESET_RUNS   := $(call reset_runs,verilator sim)

reset_seeds:
	@rm -f $(RESET_RUNS)
	@$(MAKE) --no-print-directory -k -j$(RESET_JOBS) $(RESET_RUNS) || true
	@f=0 ; for run in $(RESET_RUNS) ; do [ -f $$run ] || f=$$((f + 1)) ; done ; \
	echo "$$(( $(words $(RESET_RUNS)) - f )) passed, $$f failed" ; test $$f -eq 0

$(filter-out $(RESET_VL_ONE),$(call reset_runs,verilator)): | $(RESET_VL_ONE)

# A run that could not start or build stops the Verilator runs behind it
$(RESET_DIR)/%.ok: FORCE
	@mkdir -p $(dir $@)
	@simulator=$(patsubst %/,%,$(dir $*)) ; name=$(notdir $*) ; test=$${name%_s*} ; seed=$${name##*_s} ; \
	SIM_RUN='$(RESET_SIM_$(patsubst %/,%,$(dir $*)))' python3 dv/scripts/run_top.py --test $$test --seed $$seed \
	  --timeout $(RESET_TIMEOUT) --build-dir $(RESET_DIR)/$* > $(RESET_DIR)/$*.log 2>&1 ; rc=$$? ; \
	if [ $$rc -eq 0 ] ; then echo "PASS $$simulator $$test seed $$seed" ; touch $@ ; \
	else echo "FAIL $$simulator $$test seed $$seed, log $(RESET_DIR)/$*.log" ; [ $$rc -ne 2 ] ; fi

# KILL SWEEP: the kill, stop and reset tests at RESET_SEEDS in the simulator only (outside CI)
KILL_TESTS := e2e_abort_md e2e_edge_error_abort e2e_reset_drain e2e_bus_error e2e_error_abort_next \
              e2e_error_reset e2e_error_ring e2e_error_last_write e2e_kill_queued e2e_abort e2e_abort_slices \
              e2e_stream_reset e2e_reset e2e_reset_busy e2e_reset_pending e2e_reset_pulse1 e2e_reset_pulse2 \
              e2e_reset_cut e2e_geom_reset_resize e2e_edge_slots e2e_edge_slots_reuse reconf_reset reconf_random
KILL_RUNS  := $(foreach s,$(RESET_SEEDS),$(foreach t,$(KILL_TESTS),$(RESET_DIR)/sim/$(t)_s$(s).ok))

kill_seeds:
	@rm -f $(KILL_RUNS)
	@$(MAKE) --no-print-directory -k -j$(RESET_JOBS) $(KILL_RUNS) || true
	@f=0 ; for run in $(KILL_RUNS) ; do [ -f $$run ] || f=$$((f + 1)) ; done ; \
	echo "$$(( $(words $(KILL_RUNS)) - f )) passed, $$f failed" ; test $$f -eq 0

# TOP-LEVEL TESTS FROM UNKNOWN VALUES (outside CI)
# Each of RTL_UNKNOWN_TESTS runs on the RTL in four states from unknown values, with assertions on,
# in a folder of its own. Any test of the suite can be named.
RTL_UNKNOWN_TESTS   ?= e2e_kill_queued e2e_error_random e2e_error_random_2 e2e_abort e2e_abort_md e2e_stream_reset
RTL_UNKNOWN_JOBS    ?= 2
RTL_UNKNOWN_TIMEOUT ?= 7200
RTL_UNKNOWN_DIR     := $(BUILD)/rtl_unknown
RTL_UNKNOWN_RUNS     = $(foreach t,$(RTL_UNKNOWN_TESTS),$(RTL_UNKNOWN_DIR)/$(t).ok)

rtl_unknown:
	@test -n "$(strip $(RTL_UNKNOWN_TESTS))" || { echo "FAIL rtl_unknown: RTL_UNKNOWN_TESTS names no test" ; exit 1 ; }
	@rm -f $(RTL_UNKNOWN_RUNS)
	@$(MAKE) --no-print-directory -k -j$(RTL_UNKNOWN_JOBS) $(RTL_UNKNOWN_RUNS) || true
	@f=0 ; for run in $(RTL_UNKNOWN_RUNS) ; do [ -f $$run ] || f=$$((f + 1)) ; done ; \
	echo "$$(( $(words $(RTL_UNKNOWN_RUNS)) - f )) passed, $$f failed" ; test $$f -eq 0

$(RTL_UNKNOWN_DIR)/%.ok: FORCE
	@mkdir -p $(RTL_UNKNOWN_DIR)
	@rm -rf $(RTL_UNKNOWN_DIR)/$* ; \
	SIM_RUN='$(RTL_UNKNOWN_TOP)' python3 dv/scripts/run_top.py --test $* --seed $(SEED) \
	  --timeout $(RTL_UNKNOWN_TIMEOUT) --build-dir $(RTL_UNKNOWN_DIR)/$* > $(RTL_UNKNOWN_DIR)/$*.log 2>&1 ; rc=$$? ; \
	took=$$(grep '^run_top: .* s wall' $(RTL_UNKNOWN_DIR)/$*.log | tail -1 | cut -d: -f2) ; \
	if [ $$rc -eq 0 ] ; then echo "PASS $* from unknown values,$$took" ; touch $@ ; \
	else echo "FAIL $* from unknown values,$$took log $(RTL_UNKNOWN_DIR)/$*.log" ; tail -3 $(RTL_UNKNOWN_DIR)/$*.log ; exit 1 ; fi

# RATE TARGET: four 60-frame runs compared with the model (outside CI, make -j2 rate).
# Each run passes only when its streams decode in ffmpeg equal to the reconstruction.
RATE_RUNS  := rate_180k rate_240k rate_retarget rate_cut_noise
RATE_CLIPS := testsrc2_qcif_60 mandelbrot_cut_noise_qvga
# Runs on clips the law's constants were not chosen on (make rate-unseen-model on the model alone).
# make rate-unseen runs all but the 1280x720 one in the simulator against the model.
UNSEEN_RUNS       := rate_bars_retarget rate_zoneplate_idr rate_life
UNSEEN_RUN_CLIPS  := bars_cellauto_qvga_60 zoneplate_480x272_60 life_nhd_60
UNSEEN_CLIPS      := $(UNSEEN_RUN_CLIPS) sierpinski_720p_60
# Model runs of the rate reports side by side
RATE_JOBS         ?= 2
# New runs, their TARGETs set by the rule of the verification note (make rate-new-targets checks it).
# make rate-new runs all but the 1280x720 one in the simulator against the model.
NEW_RUNS          := rate_perlin_retarget rate_hald_idr rate_checker_cut
NEW_RUN_CLIPS     := perlin_nhd_60 hald_rotate_qvga_60 checker_cut_gradients_800x448_60
NEW_CLIPS         := $(NEW_RUN_CLIPS) spectrum_zoom_720p_60
rate: $(foreach r,$(RATE_RUNS),$(BUILD)/rate/$(r).ok)
	python3 dv/scripts/rate_report.py $(foreach r,$(RATE_RUNS),--run $(r)=$(BUILD)/rate/$(r)_s$(SEED))

# The clips are made once, ahead of the runs, so that parallel runs do not race on them
$(BUILD)/rate/%.ok: $(foreach c,$(RATE_CLIPS) $(UNSEEN_RUN_CLIPS) $(NEW_RUN_CLIPS),$(BUILD)/rate/clips/$(c).recipe) FORCE
	@rm -f $@
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test $* --seed $(SEED) --build-dir $(BUILD)/rate
	@touch $@

$(BUILD)/rate/clips/%.recipe $(BUILD)/pruning/clips/%.recipe: dv/tests/cases/%.json
	@mkdir -p $(dir $@)
	python3 dv/scripts/make_clip.py $< $(basename $@).nv12
	cp $< $@

# The same four runs on the reference model alone
rate-model: $(BUILD)/gvm/gvm $(foreach c,$(RATE_CLIPS),$(BUILD)/rate/clips/$(c).recipe)
	python3 dv/scripts/rate_report.py --model $(BUILD)/gvm/gvm --clip-dir $(BUILD)/rate/clips --runs seen --jobs $(RATE_JOBS)

# UNSEEN RATE RUNS on clips the law's constants were not chosen on: all four on the model alone
rate-unseen-model: $(BUILD)/gvm/gvm $(foreach c,$(UNSEEN_CLIPS),$(BUILD)/rate/clips/$(c).recipe)
	python3 dv/scripts/rate_report.py --model $(BUILD)/gvm/gvm --clip-dir $(BUILD)/rate/clips --runs unseen --jobs $(RATE_JOBS)

rate-unseen: $(foreach r,$(UNSEEN_RUNS),$(BUILD)/rate/$(r).ok)
	python3 dv/scripts/rate_report.py $(foreach r,$(UNSEEN_RUNS),--run $(r)=$(BUILD)/rate/$(r)_s$(SEED))

# NEW RATE RUNS: all four on the model alone, three in the simulator, and the TARGET rule
rate-new-model: $(BUILD)/gvm/gvm $(foreach c,$(NEW_CLIPS),$(BUILD)/rate/clips/$(c).recipe)
	python3 dv/scripts/rate_report.py --model $(BUILD)/gvm/gvm --clip-dir $(BUILD)/rate/clips --runs new --jobs $(RATE_JOBS)

rate-new: $(foreach r,$(NEW_RUNS),$(BUILD)/rate/$(r).ok)
	python3 dv/scripts/rate_report.py $(foreach r,$(NEW_RUNS),--run $(r)=$(BUILD)/rate/$(r)_s$(SEED))

# Frames whose TARGET is out of reach at constant QP_MIN or QP_MAX, per group (RATE_GROUP)
RATE_GROUP ?= unseen
rate-reach: $(BUILD)/gvm/gvm $(foreach c,$(RATE_CLIPS) $(UNSEEN_CLIPS) $(NEW_CLIPS),$(BUILD)/rate/clips/$(c).recipe)
	python3 dv/scripts/rate_report.py --model $(BUILD)/gvm/gvm --clip-dir $(BUILD)/rate/clips --reach --runs $(RATE_GROUP) \
	  --jobs $(RATE_JOBS)

rate-new-targets: $(BUILD)/gvm/gvm $(foreach c,$(NEW_CLIPS),$(BUILD)/rate/clips/$(c).recipe)
	python3 dv/scripts/rate_report.py --model $(BUILD)/gvm/gvm --clip-dir $(BUILD)/rate/clips --targets --jobs $(RATE_JOBS)

# PRUNING TARGET: pruned against exhaustive RDO on the model, and the RTL
# against the pruned model on the QCIF clips at the QPs e2e_prune_clips leaves
# out (outside CI, make -j2 pruning)
PRUNE_RUNS  := prune_rotation1 prune_rotation2
PRUNE_CLIPS := testsrc_qcif smptebars_qcif mandelbrot_qcif noise_qcif
pruning: $(BUILD)/gvm/gvm $(foreach r,$(PRUNE_RUNS),$(BUILD)/pruning/$(r).ok)
	python3 dv/scripts/pruning.py $(BUILD)/gvm/gvm --build $(BUILD)/pruning --jobs 2

$(BUILD)/pruning/%.ok: $(foreach c,$(PRUNE_CLIPS),$(BUILD)/pruning/clips/$(c).recipe) FORCE
	@rm -f $@
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test $* --seed $(SEED) --build-dir $(BUILD)/pruning
	@touch $@

$(BUILD)/gvm/gvm: $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(dir $@)
	gcc -std=c99 -O2 -Wall -Wextra -Werror -o $@ $(filter %.c,$^) -lm

# FORMAL PROOFS
FORMAL_JOBS ?= $(JOBS)
formal:
	FORMAL_BUILD=$(abspath $(BUILD))/formal FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh

# REFERENCE MODEL: builds and runs its own self-tests
model:
	BUILD_DIR=$(BUILD)/model dv/model/tests/run_model_tests.sh

# BIN BOUND STUDY: CABAC under each writer cycle rule against CAVLC at equal QP (outside CI)
cabac-rules: $(BUILD)/gvm/gvm
	python3 dv/scripts/cabac_rules.py $(BUILD)/gvm/gvm $(BUILD)/cabac_rules --jobs $(JOBS)

# MUTANTS of the units whose own tests pass, and of the top, whose rows name top-level tests. The
# equivalence proofs of the rows that the table calls equivalent run with them.
MUTANT_UNITS ?= ctrl rc odma wrarb fetch dbf bsw tq rate intra ime fme interp md cabac cabacbins cabacrate top
mutants:
	SIM_RUN="$(SIM_RUN_CMD)" SIM_TOP_RUN='$(SIM_TOP_MUTANT)' python3 dv/mutants/run.py --build $(BUILD)/mutants \
	  --units "$(MUTANT_UNITS)" --jobs $(JOBS)

# DELIBERATE TEST BUGS of the rate law on a copy of the RTL and the model, each of which the gv_rc
# unit test must fail on a landing bound (outside CI)
rate-bugs:
	SIM_RUN="$(SIM_RUN_CMD)" python3 dv/rate_bugs/run.py --build $(BUILD)/rate_bugs

# COVERAGE: unit tests and the regression suite again in Verilator, from random state with assertions on.
# The reference model is compiled into every top-level test, so that one build serves them all.
COV        := $(BUILD)/coverage
VL_SIM     := python3 dv/scripts/vl_sim.py --build-dir $(COV)/verilator
# The three top-level builds start together, so each compiles with four jobs to fit in memory.
VL_TOP     := $(VL_SIM) --build-jobs 4 --filelist {filelist} --top {top} --seed {seed} --coverage-by-outdir -- {plusargs}
VLARGS_fetch_intra := --vflag=-GINTER=0
VLARGS_md_intra    := --vflag=-GINTER_ENABLE=0
VLARGS_md_kill_chroma := --vflag=+define+GV_TB_KILL_FIRST=0
VLARGS_md_kill_i4     := --vflag=+define+GV_TB_KILL_FIRST=2
VLARGS_md_kill_inter  := --vflag=+define+GV_TB_KILL_FIRST=3
VLARGS_ctrl_single := --vflag=+define+GV_TB_SINGLE
VLARGS_bsw_worst       := --vflag=+define+GV_TB_WORST
VLARGS_bsw_worst_cavlc := --vflag=+define+GV_TB_WORST --vflag=+define+GV_TB_WORST_CAVLC
VLARGS_bsw_worst_dense := --vflag=+define+GV_TB_WORST --vflag=+define+GV_TB_WORST_DENSE
VLARGS_bsw_worst_mix   := --vflag=+define+GV_TB_WORST --vflag=+define+GV_TB_WORST_MIX
VLARGS_ram_macro       := --vflag=+define+GV_RAM_MACROS
# COV_BUILDS="intra single" measures the reduced builds alone
COV_BUILDS    ?= default intra single
# builds whose figures are printed without gating (none at present)
COV_REPORT_ONLY :=
# a test with a seed of its own runs in a folder named after that seed
cov_top_runs  = $(shell python3 dv/scripts/run_top.py --list regression --coverage --list-runs --seed $(SEED) --list-build $(1))
cov_top_data  = $(foreach r,$(call cov_top_runs,$(1)),$(COV)/top/$(r)/coverage.dat)
COV_TOP_DATA  = $(foreach b,$(COV_BUILDS),$(call cov_top_data,$(b)))
comma := ,
cov_list = $(subst $(eval) ,$(comma),$(strip $(1)))
# unit runs known to fail in Verilator, left out of coverage (none at present)
COV_UNIT_KNOWN    :=
COV_UNIT_RUNS     := $(filter-out $(COV_UNIT_KNOWN),$(UNIT_RUNS))
# unit runs per build: the intra-only build takes the intra variants, and the single-stream build
# the single-stream variant of the control unit and the units without a stream-count parameter,
# since ODMA and RC run with their own count
COV_UNITS_default := $(filter-out $(COV_UNIT_KNOWN),$(UNIT_TESTS))
COV_UNITS_intra   := $(filter-out fetch md ime fme interp $(COV_UNIT_KNOWN),$(UNIT_TESTS)) fetch_intra md_intra
COV_UNITS_single  := $(filter-out odma rc ctrl $(COV_UNIT_KNOWN),$(UNIT_TESTS)) ctrl_single
cov_build = '$(1)=$(FLIST_$(1))=$(call cov_list,$(foreach u,$(COV_UNITS_$(1)),$(COV)/unit/$(u).dat) $(call cov_top_data,$(1)))'

# The CABAC coder and binarizer, which no build holds yet, are measured on their own unit tests
cov_cabac := 'cabac=$(CABAC_FLIST)=$(COV)/unit/cabac.dat'
cov_cabacbins := 'cabacbins=$(CABACBINS_FLIST)=$(COV)/unit/cabacbins.dat'

# The regression suite runs beside the unit runs, not after them, and starts first.
coverage: $(COV)/top.ok $(foreach u,$(COV_UNIT_RUNS),$(COV)/unit/$(u).dat)
	python3 dv/scripts/coverage.py --out $(COV)/report \
	  $(foreach b,$(COV_BUILDS),--build $(call cov_build,$(b))) --build $(cov_cabac) --build $(cov_cabacbins) \
	  $(foreach b,$(COV_REPORT_ONLY),--report-only $(b)) \
	  --cover-data $(COV_TOP_DATA)

coverage_cabac: $(COV)/unit/cabac.dat
	python3 dv/scripts/coverage.py --out $(COV)/cabac_report --build $(cov_cabac)

coverage_cabacbins: $(COV)/unit/cabacbins.dat
	python3 dv/scripts/coverage.py --out $(COV)/cabacbins_report --build $(cov_cabacbins)

$(COV)/top.ok: FORCE
	@mkdir -p $(COV) ; rm -f $@
	SIM_RUN='$(VL_TOP)' python3 dv/scripts/run_top.py --suite regression --coverage --model-build --prebuild --jobs $(JOBS) --build-dir $(COV)/top \
	  $(foreach b,$(COV_BUILDS),--list-build $(b))
	@touch $@

$(COV)/unit/%.dat: FORCE
	@mkdir -p $(COV)/unit
	@rm -f $@
	@$(VL_SIM) --filelist dv/unit/$(call unit_dir,$*)/test.f --top tb_$(call unit_dir,$*) --seed $(SEED) \
	  --coverage $@ $(VLARGS_$*) -- +seed=$(SEED) > $(COV)/unit/$*.log 2>&1 ; rc=$$? ; \
	if [ $$rc -eq 0 ] && grep -q "^PASS tb_$(call unit_dir,$*)" $(COV)/unit/$*.log && [ -f $@ ] ; then echo "PASS unit $* (Verilator)" ; \
	else echo "FAIL unit $* in Verilator (exit $$rc, log $(COV)/unit/$*.log)" ; tail -20 $(COV)/unit/$*.log ; rm -f $@ ; exit 1 ; fi

# SYNTHESIS AT THE SLOW CORNER (outside CI): synth for the default build, synth_intra and synth_single
# for the reduced builds
SYNTH_DIR  = $(BUILD)/synth/$(1)
rtl_files  = $(filter-out +% -%,$(shell cat $(FLIST_$(1)))) $(wildcard rtl/include/*)

synth: synth_default

synth_%: FORCE
	@mkdir -p $(call SYNTH_DIR,$*)
	@rm -f $(call SYNTH_DIR,$*)/rtl.sha256
	$(call synth_run,$(FLIST_$*),gv_venc_top,$(PARAMS_$*),$(call SYNTH_DIR,$*)/gv_venc_top.v,$(call SYNTH_DIR,$*)/stat.txt,$(call SYNTH_DIR,$*)/synth.log) || (tail -20 $(call SYNTH_DIR,$*)/synth.log; exit 1)
	@sha256sum $(call rtl_files,$*) > $(call SYNTH_DIR,$*)/rtl.sha256
	@$(call synth_summary,$(call SYNTH_DIR,$*)/synth.log)

$(BUILD)/synth/%/gv_venc_top.v:
	$(MAKE) --no-print-directory synth_$*

# SYNTHESIS OF ONE UNIT as its layout synthesizes it, for the unit's register count and area
# (outside CI, make synth_units SYNTH_UNITS="ctrl16 ctrl")
SYNTH_UNITS ?= ctrl16
synth_units: $(foreach u,$(SYNTH_UNITS),$(BUILD)/synth_unit/$(u).ok)

$(BUILD)/synth_unit/%.ok: FORCE
	@mkdir -p $(BUILD)/synth_unit/$*
	@rm -f $@
	$(call synth_run,$(or $(SYNTH_FLIST_$*),rtl/gv_venc.f),$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(BUILD)/synth_unit/$*/$(PNR_TOP_$*).v,$(BUILD)/synth_unit/$*/stat.txt,$(BUILD)/synth_unit/$*/synth.log) || (tail -20 $(BUILD)/synth_unit/$*/synth.log; exit 1)
	@$(call synth_summary,$(BUILD)/synth_unit/$*/synth.log)
	@touch $@

# GATE-LEVEL SIMULATION OF A SYNTHESIZED BUILD (outside CI)
# gls_reset resets the netlist of GLS_BUILD from unknown values. gls then runs each of GLS_TESTS on
# the netlist and on the RTL, and the netlist must write the same output.
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_BUILD ?= default
GLS_TESTS ?= reg_basic e2e_qp0 e2e_narrow e2e_bus_error e2e_badcfg e2e_resize e2e_cbr
GLS_START ?= unknown
# e2e_cbr runs for more than an hour on the default netlist, past the runner's own limit
GLS_TIMEOUT ?= 14400
GLS_SIM_unknown = $(GLS_TOP)
GLS_SIM_random  = $(GLS_TOP_RANDOM)
GLS_DIR     = $(BUILD)/gls/$(1)
TB_DEFINE_intra  := GV_TB_INTRA
TB_DEFINE_single := GV_TB_SINGLE

gls: gls_reset_$(GLS_BUILD)
	@rm -f $(foreach t,$(GLS_TESTS),$(call GLS_DIR,$(GLS_BUILD))/$(t).ok)
	@$(MAKE) --no-print-directory -k $(foreach t,$(GLS_TESTS),$(call GLS_DIR,$(GLS_BUILD))/$(t).ok) || true
	@f=0 ; for t in $(GLS_TESTS) ; do [ -f $(call GLS_DIR,$(GLS_BUILD))/$$t.ok ] || { echo "FAIL gls $$t" ; f=$$((f + 1)) ; } ; done ; \
	echo "$$(( $(words $(GLS_TESTS)) - f )) passed, $$f failed on the $(GLS_BUILD) netlist" ; test $$f -eq 0

# The netlist and the RTL runs of one test, each in a folder of its own
$(BUILD)/gls/%.ok: FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@build=$(patsubst %/,%,$(dir $*)) ; test=$(notdir $*) ; dir=$(BUILD)/gls/$* ; rm -rf $$dir ; \
	SIM_RUN='$(GLS_SIM_$(GLS_START))' python3 dv/scripts/run_top.py --test $$test --seed $(SEED) --rtl-list $(BUILD)/gls/$$build/netlist.f \
	  --netlist --timeout $(GLS_TIMEOUT) --build-dir $$dir/netlist > $$dir.log 2>&1 && \
	SIM_RUN='$(SIM_TOP)' python3 dv/scripts/run_top.py --test $$test --seed $(SEED) --build-dir $$dir/rtl >> $$dir.log 2>&1 || \
	{ echo "FAIL gls $$test on the $$build netlist (log $$dir.log)" ; tail -20 $$dir.log ; exit 1 ; } ; \
	if diff -r $$dir/rtl/$${test}_s*/out $$dir/netlist/$${test}_s*/out > /dev/null ; then \
	  echo "PASS gls $$test: the $$build netlist wrote the streams, reconstruction and records of the RTL ($(GLS_START) start)" ; touch $@ ; \
	else echo "FAIL gls $$test: the $$build netlist's output differs from the RTL's" ; exit 1 ; fi

gls_reset: gls_reset_default

# Each reset check runs once for every power-on width, from unknown values.
# gls_reset_runs(folder, defines, design file list, what)
GLS_RESET_WIDTHS := 1 2 3
gls_reset_runs = f=0 ; for w in $(GLS_RESET_WIDTHS) ; do \
	  printf "%s\n" $(addprefix +define+,$(2)) +define+GV_TB_POWER_ON_CYCLES=$$w "-f $(3)" dv/gls/tb_gls_reset.sv > $(1)/reset_p$$w.f ; \
	  $(call gls_run,$(1)/reset_p$$w.f,tb_gls_reset,$(1)/reset_p$$w.log) ; rc=$$? ; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS tb_gls_reset" $(1)/reset_p$$w.log ; then echo "PASS reset check of $(4) from unknown values, $$w-cycle power-on" ; \
	  else echo "FAIL reset check of $(4), $$w-cycle power-on (exit $$rc, log $(1)/reset_p$$w.log)" ; tail -20 $(1)/reset_p$$w.log ; f=$$((f + 1)) ; fi ; \
	done ; test $$f -eq 0

# The netlist must have been synthesized from the RTL as it stands
gls_reset_%: $(BUILD)/synth/%/gv_venc_top.v FORCE
	@mkdir -p $(call GLS_DIR,$*)
	@sha256sum --quiet -c $(BUILD)/synth/$*/rtl.sha256 || { echo "FAIL gls: the $* netlist is older than the RTL, run make synth_$*" ; exit 1 ; }
	@printf "%s\n" +incdir+rtl/include $(BUILD)/synth/$*/gv_venc_top.v $(ASAP7_CELL_MODELS) $(addprefix dv/gls/,$(addsuffix .v,$(RAM_MACROS))) > $(call GLS_DIR,$*)/netlist.f
	@$(call gls_reset_runs,$(call GLS_DIR,$*),$(TB_DEFINE_$*),$(call GLS_DIR,$*)/netlist.f,the $* netlist)

# The same reset check on the RTL, from unknown values. Two more runs dump the first cycles after
# a one-cycle and a three-cycle power-on pulse, and the report lists the signals unknown after the
# first and known after the second (build/gls_rtl/unknown.txt).
gls_reset_rtl:
	@mkdir -p $(BUILD)/gls_rtl
	@$(call gls_reset_runs,$(BUILD)/gls_rtl,,rtl/gv_venc.f,the RTL)
	@for w in 1 3 ; do \
	  printf "%s\n" +define+GV_TB_POWER_ON_CYCLES=$$w "-f rtl/gv_venc.f" dv/gls/tb_gls_reset.sv \
	    +unknown_vcd=$(BUILD)/gls_rtl/unknown_p$$w.vcd $(GLS_DUMP_ARRAYS) > $(BUILD)/gls_rtl/dump_p$$w.f ; \
	  $(call gls_run,$(BUILD)/gls_rtl/dump_p$$w.f,tb_gls_reset,$(BUILD)/gls_rtl/dump_p$$w.log) ; rc=$$? ; \
	  [ $$rc -eq 0 ] && grep -q "^DUMP tb_gls_reset" $(BUILD)/gls_rtl/dump_p$$w.log || \
	    { echo "FAIL dump after the $$w-cycle pulse (exit $$rc, log $(BUILD)/gls_rtl/dump_p$$w.log)" ; exit 1 ; } ; \
	done
	@python3 dv/scripts/unknown_report.py $(BUILD)/gls_rtl/unknown_p1.vcd $(BUILD)/gls_rtl/unknown_p3.vcd > $(BUILD)/gls_rtl/unknown.txt ; \
	rc=$$? ; tail -1 $(BUILD)/gls_rtl/unknown.txt ; test $$rc -eq 0

# LAYOUT, UNIT BY UNIT (outside CI): top module, name in the results table, core utilization in
# percent, parameters. Every unit takes the one configuration and constraints in syn/ and the
# synthesis aim of make synth. The utilization is a floorplan setting of each unit.
PNR_UNITS     ?= dbf ctrl ctrl16 rc odma bsw wrarb ime fetch fme md ram
PNR_TOP_dbf   := gv_dbf
PNR_TOP_ctrl  := gv_ctrl
PNR_TOP_rc    := gv_rc
PNR_TOP_odma  := gv_odma
PNR_TOP_bsw   := gv_bsw
PNR_TOP_wrarb := gv_axi_wr_arb
PNR_TOP_ime   := gv_ime
PNR_TOP_fetch := gv_fetch
PNR_TOP_fme   := gv_fme
PNR_TOP_md    := gv_md
PNR_TOP_ctrl16 := gv_ctrl
PNR_TOP_ram   := gv_ram_1r1w
PNR_TOP_cabac := gv_bsw_cabac
SYNTH_FLIST_cabac := $(CABAC_FLIST)
PNR_TOP_cabacbins := gv_bsw_cabac_bins
SYNTH_FLIST_cabacbins := $(CABACBINS_FLIST)
PNR_TOP_cabacrate := gv_rate_cabac
SYNTH_FLIST_cabacrate := $(CABACRATE_FLIST)
PNR_NAME_dbf    := Deblocking (gv_dbf)
PNR_NAME_ctrl   := Control (gv_ctrl, 4 streams)
PNR_NAME_ctrl16 := Control (gv_ctrl, 16 streams)
PNR_NAME_rc     := Rate control (gv_rc)
PNR_NAME_odma   := Output DMA (gv_odma)
PNR_NAME_bsw    := Writer (gv_bsw)
PNR_NAME_wrarb  := Write arbiter (gv_axi_wr_arb)
PNR_NAME_ime    := IME (gv_ime)
PNR_NAME_fetch  := Fetch (gv_fetch)
PNR_NAME_fme    := FME (gv_fme)
PNR_NAME_md     := Mode decision (gv_md)
PNR_NAME_ram    := One RAM wrapper (gv_ram_1r1w, 128 bits by 256 words)
PNR_UTIL_default := 40
PNR_UTIL_dbf     := 30
PNR_UTIL_odma    := 15
PNR_UTIL_bsw     := 20
PNR_UTIL_wrarb   := 5
PNR_UTIL_ctrl    := 20
PNR_PARAMS_ctrl  := -GNUM_STREAMS=4
PNR_UTIL_ctrl16  := 20
PNR_UTIL_fme     := 35
PNR_UTIL_ram     := 30
PNR_UTIL_fetch   := 30
PNR_UTIL_md      := 32
PNR_PARAMS_ram   := -GWIDTH=128 -GDEPTH=256

pnr: $(foreach u,$(PNR_UNITS),$(BUILD)/pnr/$(u).ok)
	@cat $(foreach u,$(PNR_UNITS),$(BUILD)/pnr/$(u)/summary.txt)
	@$(MAKE) --no-print-directory pnr_table

# The results table of the units laid out, for doc/verification.rst and the README. It fails unless
# every unit passed its report check from the same aim, constraints and configuration, and from its
# RTL as it stands.
pnr_table:
	python3 syn/pnr_table.py --build $(BUILD)/pnr --filelist rtl/gv_venc.f --out $(BUILD)/pnr/table.rst --markdown $(BUILD)/pnr/table.md \
	  $(foreach u,$(PNR_UNITS),--unit '$(u)=$(PNR_TOP_$(u))=$(PNR_NAME_$(u))')

$(BUILD)/pnr/%.ok: FORCE
	@mkdir -p $(BUILD)/pnr
	@rm -f $@ $(BUILD)/pnr/$*/summary.txt $(BUILD)/pnr/$*/summary.json
	@$(call pnr_run,$*,$(PNR_TOP_$*),rtl/gv_venc.f,$(BUILD)/pnr/$*,$(or $(PNR_UTIL_$*),$(PNR_UTIL_default)),$(PNR_PARAMS_$*),$(BUILD)/pnr/$*.log) ; rc=$$? ; \
	if [ $$rc -eq 0 ] ; then echo "PASS pnr $*" ; touch $@ ; \
	else echo "FAIL pnr $* (exit $$rc, log $(BUILD)/pnr/$*.log)" ; tail -20 $(BUILD)/pnr/$*.log ; exit 1 ; fi

FORCE:

clean:
	rm -rf $(BUILD)
