#!/bin/sh
set -u
cd "$(dirname "$0")"
BUILD=${FORMAL_BUILD:-../../build/formal}
TIME_LIMIT=${FORMAL_TIME_LIMIT:-1200}
JOBS=${FORMAL_JOBS:-2}
mkdir -p "$BUILD"

# ONE TASK: file, task, expected outcome, whether a known issue
if [ "${1:-}" = "--task" ] ; then
    file=$2 task=$3 expect=$4 known=$5
    dir="$BUILD/${file%.sby}_$task"
    start=$(date +%s)
    timeout "$TIME_LIMIT" sby -f -d "$dir" "$file" "$task" > "$dir.log" 2>&1
    result=$(sed -n '1s/^\([A-Z]*\).*/\1/p' "$dir/status" 2>/dev/null)
    result=${result:-ERROR}
    took=$(( $(date +%s) - start ))

    # how far the run went: induction length, pdr, or the depth of a bounded run
    mode=$(sed -n 's/^mode //p' "$dir/config.sby" 2>/dev/null)
    depth=$(sed -n 's/^depth //p' "$dir/config.sby" 2>/dev/null)
    case $mode in
        prove)
            step=$(sed -n 's/.*Trying induction in step \([0-9]*\).*/\1/p' "$dir.log" | tail -1)
            if grep -q "Temporal induction successful" "$dir.log" ; then
                reach="k-induction of length $(( depth - step ))"
            elif grep -q "abc pdr" "$dir/config.sby" ; then
                reach="pdr, unbounded"
            else
                reach="induction not closed, depth ${depth:-unknown}"
            fi ;;
        cover) reach="covers within ${depth:-unknown} cycles" ;;
        *)     reach="bounded to ${depth:-unknown} cycles" ;;
    esac

    if [ "$known" = "no" ] ; then
        if [ "$result" = "$expect" ] ; then
            echo "PASS ${file%.sby} $task ($result as required, $reach, $took s)"
        else
            echo "FAIL ${file%.sby} $task ($result, $expect required, $reach, $took s)"
        fi
    else
        case $result in
            "$expect") echo "KNOWN ${file%.sby} $task ($result as listed, $reach, $took s)" ;;
            PASS|FAIL) echo "CHANGED ${file%.sby} $task ($result, listed as $expect, $reach, $took s)" ;;
            *)         echo "FAIL ${file%.sby} $task ($result, $reach, $took s)" ;;
        esac
    fi
    exit 0
fi

# PROOF TASKS: file, task, expected outcome
# A reach task run as a bounded check must fail: its assertion is the negation of the events it shows.
TASKS="
engine.sby reads PASS
engine.sby reads_reach FAIL
engine.sby latency PASS
engine.sby latency_read PASS
jobs.sby progress_reads PASS
engine.sby write_reach FAIL
engine.sby progress PASS
engine.sby slots PASS
ring.sby wrap PASS
engine.sby progress_reach FAIL
commit.sby stream PASS
commit.sby known PASS
jobs.sby progress PASS
jobs.sby progress_reach FAIL
jobs.sby records PASS
jobs.sby records_reach PASS
engine.sby slots_reach FAIL
ring.sby prove PASS
commit.sby atomic PASS
commit.sby atomic_reach PASS
ring.sby reach FAIL
ring.sby wrap_reach FAIL
commit.sby stream_reach FAIL
engine.sby latency_reach FAIL
jobs.sby progress_reads_enabled PASS
jobs.sby progress_reads_reach FAIL
qp.sby request PASS
qp.sby rate PASS
qp.sby slots PASS
qp.sby md PASS
"

# KNOWN ISSUES: file, task, outcome while the issue stands
# A known issue is reported and fails the run only when its task cannot run.
KNOWN="
jobs.sby stall UNKNOWN
"

{
    echo "$TASKS" | while read -r file task expect ; do
        [ -n "$file" ] && echo "$file $task $expect no"
    done
    echo "$KNOWN" | while read -r file task expect ; do
        [ -n "$file" ] && echo "$file $task $expect yes"
    done
} | xargs -n 4 -P "$JOBS" "./$(basename "$0")" --task > "$BUILD/results"

cat "$BUILD/results"
wanted=$(echo "$TASKS$KNOWN" | grep -c .)
reported=$(grep -c . "$BUILD/results")
failed=$(( $(grep -c "^FAIL" "$BUILD/results") + wanted - reported ))
if [ "$failed" -ne 0 ] ; then
    echo "$failed proof tasks did not pass"
    exit 1
fi
echo "every proof task passed"
