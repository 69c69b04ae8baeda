#!/bin/sh
set -u
cd "$(dirname "$0")"
BUILD=${FORMAL_BUILD:-../../build/formal}
TIME_LIMIT=${FORMAL_TIME_LIMIT:-600}
mkdir -p "$BUILD"
rm -f "$BUILD/failed"

# PROOF TASKS: file, task, expected outcome
TASKS="
commit.sby stream PASS
commit.sby slots PASS
ring.sby prove PASS
ring.sby reach FAIL
jobs.sby records PASS
jobs.sby records_reach PASS
jobs.sby progress PASS
jobs.sby progress_reach FAIL
commit.sby known PASS
"

# KNOWN ISSUES: file, task, outcome while the issue stands
# A known issue is reported and fails the run only when its task cannot run.
KNOWN="
"

run_task() {
    dir="$BUILD/${1%.sby}_$2"
    start=$(date +%s)
    timeout "$TIME_LIMIT" sby -f -d "$dir" "$1" "$2" > "$dir.log" 2>&1
    result=$(sed -n '1s/^\([A-Z]*\).*/\1/p' "$dir/status" 2>/dev/null)
    echo "${result:-ERROR} $(( $(date +%s) - start ))"
}

echo "$TASKS" | while read -r file task expect ; do
    [ -n "$file" ] || continue
    set -- $(run_task "$file" "$task")
    if [ "$1" = "$expect" ] ; then
        echo "PASS ${file%.sby} $task ($1 as required, $2 s)"
    else
        echo "FAIL ${file%.sby} $task ($1, $expect required, $2 s)"
        echo "$file $task" >> "$BUILD/failed"
    fi
done

echo "$KNOWN" | while read -r file task expect ; do
    [ -n "$file" ] || continue
    set -- $(run_task "$file" "$task")
    case $1 in
        "$expect") echo "KNOWN ${file%.sby} $task ($1 as listed, $2 s)" ;;
        PASS|FAIL) echo "CHANGED ${file%.sby} $task ($1, listed as $expect, $2 s)" ;;
        *)         echo "FAIL ${file%.sby} $task ($1, $2 s)" ; echo "$file $task" >> "$BUILD/failed" ;;
    esac
done

if [ -s "$BUILD/failed" ] ; then
    echo "$(wc -l < "$BUILD/failed") proof tasks did not pass"
    rm -f "$BUILD/failed"
    exit 1
fi
echo "every proof task passed"
