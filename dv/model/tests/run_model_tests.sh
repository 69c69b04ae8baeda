#!/bin/sh
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/model}
mkdir -p "$build"

# TOOLS
if ! command -v ffmpeg >/dev/null || ! command -v ffprobe >/dev/null; then
    echo "run_model_tests: installing ffmpeg"
    (apt-get update -qq && apt-get install -y -qq ffmpeg) >/dev/null 2>&1 || true
fi
for tool in gcc ffmpeg ffprobe python3 verilator; do
    command -v "$tool" >/dev/null || { echo "FAIL run_model_tests: $tool not available" >&2; exit 1; }
done
if ! python3 -c "import numpy" 2>/dev/null; then
    (apt-get install -y -qq python3-numpy || python3 -m pip install -q numpy) >/dev/null 2>&1 || true
fi
python3 -c "import numpy" 2>/dev/null || { echo "FAIL run_model_tests: NumPy not available" >&2; exit 1; }

# GENERATED COST TABLE, in the model and in the algorithms note
python3 "$root/dv/scripts/cabac_cost_table.py" | cmp -s - "$root/dv/model/gvm_cabac_cost.h" ||
    { echo "FAIL gvm_cabac_cost.h differs from its generator" >&2; exit 1; }
python3 "$root/dv/scripts/cabac_cost_table.py" --rst >"$build/cabac_cost.rst"
python3 - "$build/cabac_cost.rst" "$root/doc/algorithms.rst" <<'PY' ||
import sys
sys.exit(0 if open(sys.argv[1]).read() in open(sys.argv[2]).read() else 1)
PY
    { echo "FAIL the algorithms note's cost table differs from its generator" >&2; exit 1; }

# BUILD
model_sources=$(ls "$root"/dv/model/*.c | grep -v gvm_main.c)
cc=${CC:-gcc}
$cc -std=c99 -O2 -Wall -Wextra -Werror -o "$build/gvm" $model_sources "$root/dv/model/gvm_main.c" -lm
$cc -std=c99 -O2 -Wall -Wextra -Werror -I"$root/dv/model" -o "$build/gvm_selftest" \
    "$root/dv/model/tests/gvm_selftest.c" $model_sources -lm
$cc -std=c99 -O2 -Wall -Wextra -Werror -I"$root/dv/model" -o "$build/gvm_cabac_selftest" \
    "$root/dv/model/tests/gvm_cabac_selftest.c" $model_sources -lm

# UNIT SELF-TESTS
"$build/gvm_selftest"
"$build/gvm_cabac_selftest"

# DPI IMPORTS, compiled as C++ the way the simulator builds them
rm -rf "$build/dpi"
verilator --binary -Wall -Wno-fatal --top-module tb_gvm_dpi -Mdir "$build/dpi" -o tb_gvm_dpi \
    -CFLAGS "-O2" "$root/dv/model/gvm_dpi_pkg.sv" "$root/dv/model/tests/tb_gvm_dpi.sv" $model_sources \
    >"$build/dpi.log" 2>&1 || { cat "$build/dpi.log"; echo "FAIL tb_gvm_dpi build" >&2; exit 1; }
"$build/dpi/tb_gvm_dpi" | tee "$build/dpi_run.log"
grep -q "^PASS tb_gvm_dpi" "$build/dpi_run.log"

# STREAMS
"$root/dv/tests/cases/make_cases.sh" "$build/cases"
python3 "$root/dv/model/tests/check_streams.py" "$build/gvm" "$build/cases" "$build/streams"
