#!/usr/bin/env bash
# Prove a mutant equivalent to the unmutated RTL
#
# Usage: equiv.sh ID. The mutated file is written to a copy, and eqy compares
# the whole unit built from the original and from the copy.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "$id: not in the table"; exit 1; }
file=$(cut -f4 <<< "$row")
line=$(cut -f5 <<< "$row")
old=$(cut -f7 <<< "$row")
new=$(cut -f8 <<< "$row")
top=$(basename "$file" .v)
work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work/gate"

# Apply the mutant to a copy
current=$(sed -n "${line}p" "$root/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
[ "$current" = "$old" ] || { echo "$id: line $file:$line has changed"; exit 1; }
python3 - "$root/$file" "$work/gate/$(basename "$file")" "$line" "$new" <<'PY'
import sys
source, target, line, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
lines = open(source).read().split("\n")
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(target, "w").write("\n".join(lines))
PY

# Read every unit file, the mutated one from the copy
gold_files=$(ls "$root"/rtl/af_*.v | grep -v '/af_ifu\.v$' | tr '\n' ' ')
gate_files=$(ls "$root"/rtl/af_*.v | grep -v '/af_ifu\.v$' | grep -v "/$(basename "$file")\$" | tr '\n' ' ')
gate_files="$gate_files $work/gate/$(basename "$file")"

# Leave the net that the mutated line drives unmatched, so the proof runs
# through it to the registers and ports that read it
net=$(sed -E 's/^(assign|wire|reg)[[:space:]]+(\[[^]]*\][[:space:]]*)?//; s/[[:space:]]*(\[[^]]*\])?[[:space:]]*<?=.*//' <<< "$new")

# Try identical netlists first. Both sides are optimized the same way and
# their source attributes dropped; if the netlists then match, the mutant is
# equivalent without a partitioned proof, which the larger units need hours for.
echo "== equivalence $id ($file:$line), netlist compare"
# Some units do not elaborate through read_slang in this flow; those are read
# by the built-in Verilog front end instead, for both sides alike.
optimize="prep -top $top; flatten; opt -full; opt_clean -purge; attrmap -remove src; attrmap -modattr -remove src"
for side in gold gate; do
  if [ "$side" = gold ]; then files=$gold_files; else files=$gate_files; fi
  yosys -q -p "read_slang -I $root/rtl/include --top $top $files; $optimize; write_rtlil $work/$side.il" \
    > "$work/$side.yosys.log" 2>&1 ||
    yosys -q -p "read_verilog -sv -I $root/rtl/include $files; $optimize; write_rtlil $work/$side.il" \
      > "$work/$side.yosys.log" 2>&1 || { tail -5 "$work/$side.yosys.log"; echo "$id NOT PROVED"; exit 1; }
done
if cmp -s <(grep -v '^#' "$work/gold.il") <(grep -v '^#' "$work/gate.il"); then
  echo "$id EQUIVALENT (identical netlists after optimization)"
  exit 0
fi

# Match the registers by name and prove every output and next state equal by
# induction
echo "== equivalence $id, induction over matched registers"
if yosys -p "read_rtlil $work/gold.il; rename $top gold; read_rtlil $work/gate.il; rename $top gate; equiv_make gold gate equiv; hierarchy -top equiv; equiv_simple; equiv_induct; equiv_status -assert" \
  > "$work/induct.log" 2>&1; then
  echo "$id EQUIVALENT (induction over matched registers)"
  exit 0
fi

# Prove a miter of the two units by k-induction where one is written for the
# mutant. It models the neighbors that the unit's outputs feed back through,
# and states the relation between the two copies' registers.
miter=$root/dv/mutants/miter/$id.sv
if [ -f "$miter" ]; then
  echo "== equivalence $id, miter proof by induction"
  sed "s/^module $top\b/module ${top}_mutant/" "$work/gate/$(basename "$file")" > "$work/${top}_mutant.v"
  cat > "$work/$id.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top ${top}_miter af_defines.vh $(basename "$file") ${top}_mutant.v $id.sv
prep -top ${top}_miter
flatten
memory_map
opt -fast
setundef -anyseq

[files]
$root/rtl/include/af_defines.vh
$root/$file
$work/${top}_mutant.v
$miter
SBY
  if (cd "$work" && TMPDIR=/tmp timeout 900 sby -f -d miter "$id.sby" > miter.log 2>&1) &&
    grep -q "DONE (PASS" "$work/miter.log"; then
    echo "$id EQUIVALENT (miter proved by induction)"
    exit 0
  fi
  grep -E "failed assertion|DONE|ERROR" "$work/miter.log" | head -5
  echo "$id NOT PROVED"
  exit 1
fi

cat > "$work/$id.eqy" <<EQY
[gold]
read_slang -I $root/rtl/include --top $top $gold_files
prep -top $top

[gate]
read_slang -I $root/rtl/include --top $top $gate_files
prep -top $top

[match $top]
gold-nomatch $net
gate-nomatch $net

[strategy prove]
use sby
engine abc pdr
depth 2
EQY

echo "== equivalence $id ($file:$line)"
cd "$work"
if eqy -j "$(nproc)" -f "$id.eqy" > eqy.log 2>&1 && grep -q "PASS" eqy.log; then
  echo "$id EQUIVALENT"
else
  tail -5 eqy.log
  echo "$id NOT PROVED"
  exit 1
fi
