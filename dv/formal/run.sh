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

    # The read latency proof of the engine turns takes about ten minutes alone by abc pdr, and up
    # to three times that on a loaded two-core machine, so it gets twice the limit of the others.
    limit=$TIME_LIMIT
    if [ "$file $task" = "engine.sby latency_read" ] ; then
        limit=$(( TIME_LIMIT * 2 ))
    fi
    timeout -k 30 "$limit" sby -f -d "$dir" "$file" "$task" > "$dir.log" 2>&1
    code=$?
    result=$(sed -n '1s/^\([A-Z]*\).*/\1/p' "$dir/status" 2>/dev/null)
    result=${result:-ERROR}

    # A task stopped at its limit fails, whatever sby had written by then
    if [ "$code" -eq 124 ] || [ "$code" -eq 137 ] ; then
        result="TIMEOUT"
    fi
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
wrarb.sby order PASS
wrarb.sby prompt PASS
wrarb.sby hold PASS
wrarb.sby progress PASS
wrarb.sby progress_reach FAIL
wrarb.sby rotate PASS
wrarb.sby reach PASS
"

# KNOWN ISSUES: file, task, outcome while the issue stands
# A known issue is reported and fails the run only when its task cannot run.
KNOWN="
jobs.sby stall UNKNOWN
"

# LONGEST TASKS, started first in this order, the others after them in list order
LONGEST="
engine.sby latency_read
jobs.sby progress_reads
qp.sby slots
qp.sby request
jobs.sby progress_reads_enabled
engine.sby reads
engine.sby write_reach
engine.sby latency
qp.sby md
"

{
    echo "$TASKS" | while read -r file task expect ; do
        [ -n "$file" ] && echo "$file $task $expect no"
    done
    echo "$KNOWN" | while read -r file task expect ; do
        [ -n "$file" ] && echo "$file $task $expect yes"
    done
} > "$BUILD/listed"
{
    echo "$LONGEST" | while read -r file task ; do
        [ -n "$file" ] && grep "^$file $task " "$BUILD/listed"
    done
    echo "$LONGEST" | grep . | sed 's/^\(.*\)$/^\1 /' > "$BUILD/longest"
    grep -v -f "$BUILD/longest" "$BUILD/listed"
} > "$BUILD/tasks"

# JOB SLOTS
# Under make each task takes one of make's job slots, so that the proofs share the -j slots of
# make ci with the other steps. Without make's jobserver, FORMAL_JOBS tasks run at once.
python3 - "$BUILD/tasks" "$JOBS" "./$(basename "$0")" > "$BUILD/results" <<'EOF'
import concurrent.futures
import subprocess
import sys

sys.path.insert(0, "../scripts")
from jobslots import JobSlots

tasks = [line.split() for line in open(sys.argv[1]) if line.strip()]
jobs = max(1, int(sys.argv[2]))
slots = JobSlots(jobs)


def prove(task):
    with slots.slot():
        done = subprocess.run([sys.argv[3], "--task"] + task, stdout=subprocess.PIPE, text=True)
    print(done.stdout.strip() or "FAIL %s %s (no result)" % (task[0][:-4], task[1]), flush=True)


with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
    list(pool.map(prove, tasks))
EOF

cat "$BUILD/results"
wanted=$(grep -c . "$BUILD/listed")
passed=$(grep -c "^PASS" "$BUILD/results")
known=$(grep -c "^KNOWN" "$BUILD/results")
changed=$(grep -c "^CHANGED" "$BUILD/results")
failed=$(( wanted - passed - known - changed ))
echo "proof tasks: $passed passed, $failed failed, $known known issues as listed, $changed known issues changed, of $wanted"
[ "$failed" -eq 0 ]
