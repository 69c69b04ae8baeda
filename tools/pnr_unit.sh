#!/bin/bash
# Synthesis, layout, DRC of the final database and equivalence of one unit:
# gatesyn, laypnr under OpenROAD-flow-scripts, and eqcheck of the routed
# netlist against the RTL.
# usage: tools/pnr_unit.sh UNIT TOP FILELIST BUILD_DIR UTILIZATION [-G name=value ..]
set -euo pipefail

unit=$1
top=$2
filelist=$3
dir=$(realpath -m "$4")
utilization=$5
shift 5
params=("$@")

root=$(pwd)
jobs=${NUM_CORES:-2}
aim=${SYNTH_AIM:?SYNTH_AIM is not set}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros=$(make -s --no-print-directory -f - print <<'MK'
include syn/macros.mk
print: ; @echo $(RAM_MACROS)
MK
)
libs=()
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
           asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
           asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; do
    libs+=(--lib "$lib_dir/$lib")
done
for macro in $macros; do
    libs+=(--lib "$lib_dir/$macro.lib")
done

# INPUT RECORD
# A kept netlist or layout is reused only if the unit's RTL, the constraints,
# the aim and the settings it was made from are unchanged. Anything else starts
# the unit afresh.
rtl_sum=$(python3 syn/rtl_digest.py --filelist "$filelist" --top "$top")
sdc_sum=$(sha256sum syn/constraints.sdc | cut -d' ' -f1)
config_sum=$(cat syn/config.mk syn/macros.mk syn/macro_pins.tcl syn/reset_timing.tcl syn/hold_repair.tcl | sha256sum | cut -d' ' -f1)
setup="aim $aim
constraints $sdc_sum
configuration $config_sum
rtl $rtl_sum
utilization $utilization
parameters ${params[*]:-none}"
synth_key=$(printf '%s\n' "$top" "$aim" "$sdc_sum" "$rtl_sum" "${params[*]:-none}" | sha256sum | cut -d' ' -f1)
layout_key=$(printf '%s\n' "$setup" | sha256sum | cut -d' ' -f1)
if [ "$(cat "$dir/synth/key" 2>/dev/null)" != "$synth_key" ]; then
    rm -rf "$dir/synth" "$dir/flow" "$dir/eq"
elif [ "$(cat "$dir/layout_key" 2>/dev/null)" != "$layout_key" ]; then
    rm -rf "$dir/flow" "$dir/eq/in/net.v"
fi
mkdir -p "$dir/synth" "$dir/eq/in"
printf '%s\n' "$setup" > "$dir/setup.txt"

# SYNTHESIS
if [ ! -s "$dir/synth/$top.v" ]; then
    rm -rf "$dir/eq/in/st"
    gatesyn --top "$top" "${libs[@]}" --sdc syn/constraints.sdc --same-polarity --figures "aim $aim" --threads "$jobs" \
        --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' -D GV_RAM_MACROS "${params[@]}" -f "$filelist" \
        --stages "$dir/eq/in/st" --stat "$dir/synth/stat.txt" -o "$dir/synth/$top.v.part" > "$dir/synth/synth.log" 2>&1 \
        || { tail -20 "$dir/synth/synth.log"; exit 1; }
    mv "$dir/synth/$top.v.part" "$dir/synth/$top.v"
    echo "$synth_key" > "$dir/synth/key"
fi
grep -E "FLOW-040|FLOW-046" "$dir/synth/synth.log"

# LAYOUT
flow_results=$dir/flow/results/asap7/$unit/base
flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir/flow"
           OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$jobs" SYN_DIR="$root/syn"
           UNIT="$unit" UNIT_TOP="$top" UNIT_NETLIST="$dir/synth/$top.v" UNIT_UTILIZATION="$utilization")
if [ -s "$flow_results/1_2_yosys.v" ]; then
    flow_args+=(-o "$flow_results/1_2_yosys.v" -o "$flow_results/1_2_yosys.sdc")
fi

# A changed report hook redoes the final report alone
flow_logs=$dir/flow/logs/asap7/$unit/base
flow_reports=$dir/flow/reports/asap7/$unit/base
report_key=$(sha256sum syn/report_corners.tcl | cut -d' ' -f1)
if [ "$(cat "$dir/report_key" 2>/dev/null)" != "$report_key" ]; then
    rm -f "$flow_logs/6_report.log" "$flow_logs/6_report.json" "$flow_reports/corners.rpt"
fi
TMPDIR=/tmp make "${flow_args[@]}" finish > "$dir/flow.log" 2>&1 || { tail -30 "$dir/flow.log"; exit 1; }
echo "$layout_key" > "$dir/layout_key"
echo "$report_key" > "$dir/report_key"

# DRC OF THE FINAL DATABASE
rm -f "$flow_reports/6_final_drc.txt"
RESULTS_DIR=$flow_results REPORTS_DIR=$flow_reports laypnr -exit syn/final_drc.tcl > "$dir/final_drc.log" 2>&1 \
    || { tail -20 "$dir/final_drc.log"; exit 1; }
cat "$flow_reports/6_final_drc.txt"

# EQUIVALENCE
# eqcheck refuses inputs in its working folder, so they sit one folder below it.
cp "$flow_results/6_final.v" "$dir/eq/in/net.v"
gatesyn ref --top "$top" "${libs[@]}" -D GV_RAM_MACROS "${params[@]}" -f "$filelist" \
    -o "$dir/eq/in/ref.v" --findings "$dir/eq/findings.txt" > "$dir/eq/ref.log" 2>&1 \
    || { tail -20 "$dir/eq/ref.log"; exit 1; }
{
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    sep=""
    for ((i = 1; i < ${#libs[@]}; i += 2)); do
        printf "%s'%s'" "$sep" "${libs[$i]}"
        sep=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/st']"
    echo "budget_wall_s: 3600"
    echo "report_json: 'report.json'"
} > "$dir/eq/job.yaml"
set +e
(cd "$dir/eq" && eqcheck --config job.yaml > eq.log 2>&1)
eq_status=$?
set -e
echo "equivalence exit $eq_status" > "$dir/eq/status.txt"
tail -3 "$dir/eq/eq.log"

# REPORT CHECK
python3 syn/check_pnr.py --unit "$unit" --flow "$dir/flow" --equivalence "$dir/eq/status.txt" \
    --summary "$dir/summary.txt"
