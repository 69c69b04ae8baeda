#!/bin/sh
set -eu
cd "$(dirname "$0")/../../.."
table=dv/mutants/mutants.tsv

if [ $# -eq 0 ]; then
    set -- $(awk -F'\t' 'NR > 1 && $NF ~ /^equivalent/ { print $1 }' "$table")
    if [ $# -eq 0 ]; then
        echo "no equivalent verdicts in $table" >&2
        exit 1
    fi
fi

failed=0
for id in "$@"; do
    config=dv/mutants/eqy/$id.eqy
    work=build/eqy/$id
    if [ ! -f "$config" ]; then
        echo "NOT PROVED $id: $config missing"
        failed=1
        continue
    fi

    # Mutated copy of the RTL
    rm -rf "$work"
    mkdir -p "$work"
    cp -r rtl "$work/rtl"
    if ! awk -F'\t' -v id="$id" -v root="$work" '
        $1 == id {
            file = root "/" $4; line = $5; old = $6; new = $7; found = 1
            count = 0; out = file ".mutated"
            while ((getline text < file) > 0) {
                count++
                if (count == line) {
                    trimmed = text
                    sub(/^[ \t]+/, "", trimmed); sub(/[ \t]+$/, "", trimmed)
                    if (trimmed != old) { print "line " line " of " $4 " is not the table row" > "/dev/stderr"; exit 1 }
                    start = index(text, old)
                    text = substr(text, 1, start - 1) new substr(text, start + length(old))
                    changed = 1
                }
                print text > out
            }
            close(file); close(out)
            if (!changed) exit 1
            system("mv \"" out "\" \"" file "\"")
        }
        END { if (!found) { print "no row " id > "/dev/stderr"; exit 1 } }
    ' "$table"; then
        echo "NOT PROVED $id: mutant not applied"
        failed=1
        continue
    fi

    # Proof
    if eqy -f -j "${JOBS:-6}" -d "$work/proof" "$config" > "$work/eqy.log" 2>&1 && [ -f "$work/proof/PASS" ]; then
        echo "PROVED $id"
    else
        echo "NOT PROVED $id: see $work/eqy.log"
        failed=1
    fi
done
exit $failed
