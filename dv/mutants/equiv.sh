#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a surviving mutant equivalent by k-induction
# =============================================================================
# Usage: dv/mutants/equiv.sh BUILD ID
# Copies the RTL of the row's unit with every module renamed *_mutant, applies
# the row's fault to the copy, and proves with SymbiYosys that the unit's miter
# (dv/mutants/equiv/miter_<unit>.sv) never sees the two designs differ.
set -euo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "$1")
id=$2
IFS=$'\t' read -r _ file line unit old new _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
miter=dv/mutants/equiv/miter_$unit.sv
[[ -f $miter ]] || { echo "$id $unit ERROR-no-miter"; exit 1; }
dir=$build/equiv/$id
rm -rf "$dir"
mkdir -p "$dir"

rtl=$(grep '^rtl/' "dv/unit/$unit/files.f")
pkgs=$(printf '%s\n' $rtl | grep '_pkg.sv$')
mods=$(printf '%s\n' $rtl | grep -v '_pkg.sv$')
names=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $mods)
for f in $mods; do
  cp "$f" "$dir/gold_$(basename "$f")"
  cp "$f" "$dir/gate_$(basename "$f")"
  for n in $names; do
    sed -i "s/\b$n\b/${n}_mutant/g" "$dir/gate_$(basename "$f")"
  done
done
cp $pkgs "$dir/"
cp "$miter" "$dir/"

python3 - "$dir/gate_$(basename "$file")" "$line" "$old" "$new" <<'PY' || { echo "$id $unit ERROR-line-gone"; exit 1; }
import sys
path, n, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[n - 1].strip() != old:
    sys.exit(1)
indent = lines[n - 1][: len(lines[n - 1]) - len(lines[n - 1].lstrip())]
lines[n - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY

sources="$(for f in $pkgs; do basename "$f"; done) \
  $(for f in $mods; do echo "gold_$(basename "$f")"; done) \
  $(for f in $mods; do echo "gate_$(basename "$f")"; done) $(basename "$miter")"
{
  printf '[options]\nmode prove\ndepth 2\n\n[engines]\nsmtbmc yices\n\n[script]\n'
  printf 'read_slang -DSYNTHESIS %s --top miter_%s\n' "$(echo $sources)" "$unit"
  printf 'prep -top miter_%s\nflatten\nopt_clean\n\n[files]\n' "$unit"
  for s in $sources; do printf '%s\n' "$s"; done
} > "$dir/equiv.sby"
if (cd "$dir" && TMPDIR=/tmp sby -f equiv.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$dir/sby.log"; then
  echo "$id $unit EQUIVALENT"
else
  echo "$id $unit NOT-PROVED"
  exit 1
fi
