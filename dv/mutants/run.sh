#!/usr/bin/env bash
# Run the mutant table against the tests that must catch each row
#
# Each mutant is applied to its own copy of the tree under build/mutants. A
# mutant is killed when its test fails, including by the cycle watchdog; a
# copy that does not build is reported and fails the run, because such a row
# must leave the table.
#
# With no argument every row runs, several at a time. "one ID" runs one row
# and "summary" judges the results, which is how make -j mutants runs them.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-ftq icache decode uop_queue predecode bpu_fetch top l0 uop_cache tage ras}
jobs=${MUTANT_JOBS:-$(nproc)}
work=$root/build/mutants
progs=$root/build/top/progs
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | tar xf - -C "$copy"
  # Link the programs and oracle logs, which no mutant changes
  if [ -d "$progs" ]; then
    mkdir -p "$copy/build/top"
    cp -al "$progs" "$copy/build/top/progs"
  fi
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id LINE-GONE $file:$line" | tee "$work/$id.result"
    return
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$copy" mutant-build > "$copy/build.log" 2>&1; then
    echo "$id NO-BUILD $file:$line" | tee "$work/$id.result"
    return
  fi
  local start=$SECONDS
  if make -C "$copy" "$test" > "$copy/test.log" 2>&1; then
    # Try the proof here, so that proofs run in parallel too
    if grep -q "^$id " "$root/dv/mutants/equivalent.txt" &&
      bash "$root/dv/mutants/equiv.sh" "$id" > "$copy/equiv.log" 2>&1 &&
      tail -1 "$copy/equiv.log" | grep -q EQUIVALENT; then
      echo "$id PROVED $file:$line ($test)" > "$work/$id.result"
    else
      echo "$id SURVIVED $file:$line ($test)" > "$work/$id.result"
    fi
  else
    echo "$id KILLED $file:$line ($test)" > "$work/$id.result"
    rm -rf "$copy"
  fi
  echo "$(cat "$work/$id.result"), $((SECONDS - start)) s"
}
export -f run_one
export root work

# Rows of the chosen units, those of the top-level suite first because they
# take longest
rows() {
  { awk -F'\t' 'NR > 1 && $6 ~ /^top-/' "$table"; awk -F'\t' 'NR > 1 && $6 !~ /^top-/' "$table"; } |
    while IFS=$'\t' read -r id unit kind file line test old new; do
      case " $units " in *" $unit "*) ;; *) continue ;; esac
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
    done
}

case "${1:-all}" in
  one)
    row=$(awk -F'\t' -v id="$2" '$1 == id' "$table")
    [ -n "$row" ] || { echo "$2: not in the table"; exit 1; }
    IFS=$'\t' read -r id unit kind file line test old new <<< "$row"
    rm -f "$work/$id.result"
    run_one "$id" "$file" "$line" "$test" "$old" "$new"
    exit 0
    ;;
  summary) ;;
  all)
    echo "mutants: units $units, $jobs at a time"
    rm -f "$work"/*.result
    rows | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _
    ;;
  *)
    echo "usage: run.sh [one ID | summary]"
    exit 1
    ;;
esac

# Collect one result per row; a row without one counts as not run
: > "$work/results.txt"
for id in $(tail -n +2 "$table" | awk -F'\t' -v units=" $units " 'index(units, " " $2 " ") { print $1 }'); do
  if [ -s "$work/$id.result" ]; then
    cat "$work/$id.result" >> "$work/results.txt"
  else
    echo "$id NO-RESULT" | tee -a "$work/results.txt"
  fi
done
sort -o "$work/results.txt" "$work/results.txt"
cat "$work/results.txt"

killed=$(grep -c ' KILLED ' "$work/results.txt" || true)
proved=$(grep -c ' PROVED ' "$work/results.txt" || true)
broken=$(grep -c -E ' (NO-BUILD|LINE-GONE|NO-RESULT)' "$work/results.txt" || true)
survived=0
waived=0

# A survivor passes only when it was proved equivalent or is listed as a waiver
for id in $(grep ' PROVED ' "$work/results.txt" | cut -d' ' -f1); do
  echo "$id proved equivalent"
done
for id in $(grep ' SURVIVED ' "$work/results.txt" | cut -d' ' -f1); do
  if grep -q "^$id " "$root/dv/mutants/waivers.txt"; then
    echo "$id waived: $(grep "^$id " "$root/dv/mutants/waivers.txt" | cut -d' ' -f2-)"
    waived=$((waived + 1))
  else
    echo "$id survived its test"
    survived=$((survived + 1))
  fi
done
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waivers, at most 2 are allowed"
  survived=$((survived + waived - 2))
fi

echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived, $broken not applicable or not run"
echo "$((killed + proved + waived)) passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
