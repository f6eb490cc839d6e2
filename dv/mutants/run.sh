#!/usr/bin/env bash
# Run the mutant table against the tests that must catch each row
#
# Each mutant is applied to its own copy of the tree under build/mutants. A
# mutant is killed when its test fails, including by the cycle watchdog; a
# copy that does not build is reported and fails the run, because such a row
# must leave the table.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-ftq icache decode uop_queue predecode bpu_fetch top l0 uop_cache tage ras}
jobs=${MUTANT_JOBS:-$(nproc)}
work=$root/build/mutants
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | tar xf - -C "$copy"
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id LINE-GONE $file:$line"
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
    echo "$id NO-BUILD $file:$line"
    return
  fi
  if make -C "$copy" "$test" > "$copy/test.log" 2>&1; then
    echo "$id SURVIVED $file:$line ($test)"
  else
    echo "$id KILLED $file:$line ($test)"
    rm -rf "$copy"
  fi
}
export -f run_one
export root work

echo "mutants: units $units, $jobs at a time"
tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line test old new; do
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort | tee "$work/results.txt"

killed=$(grep -c ' KILLED ' "$work/results.txt" || true)
broken=$(grep -c -E ' (NO-BUILD|LINE-GONE) ' "$work/results.txt" || true)
survived=0
proved=0
waived=0

# A survivor passes only when it is proved equivalent or listed as a waiver
for id in $(grep ' SURVIVED ' "$work/results.txt" | cut -d' ' -f1); do
  if grep -q "^$id " "$root/dv/mutants/equivalent.txt" && bash "$root/dv/mutants/equiv.sh" "$id" | tail -1 | grep -q EQUIVALENT; then
    echo "$id proved equivalent"
    proved=$((proved + 1))
  elif grep -q "^$id " "$root/dv/mutants/waivers.txt"; then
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

echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived, $broken not applicable"
echo "$((killed + proved + waived)) passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
