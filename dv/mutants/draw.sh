#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines once and write the mutant table
# =============================================================================
# Usage: dv/mutants/draw.sh COUNT SEED
# Draws COUNT RTL lines with shuf across the units, half from control logic,
# and appends one row per line to dv/mutants/mutants.tsv with the fault given
# by the first operator of dv/mutants/operators.txt that applies. Rows already
# in the table are kept; later draws only add rows.
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30} seed=${2:-1}
table=dv/mutants/mutants.tsv
units=$(grep -v -e _pkg.sv -e cou_hbmc -e cou_ram_1r1w -e cou_sync_2ff rtl/cou_hbmc.f)

# Candidate lines: logic statements outside comments, declarations and assertions
candidates() {
  for f in $units; do
    awk -v f="$f" '
      /^`ifndef SYNTHESIS/ { skip = 1 } /^`endif/ { skip = 0 }
      skip || /^\s*\/\// || /^\s*(input|output|logic|localparam|parameter|typedef|import)/ { next }
      /(<=|=).*;\s*(\/\/.*)?$/ { print f ":" NR }' "$f"
  done
}
is_control='if \(|==|!=|&&|\|\||\?|valid|ready|grant|state'
candidates > /tmp/mutant_all.txt
control=$(while IFS=: read -r f n; do sed -n "${n}p" "$f" | grep -Eq "$is_control" && echo "$f:$n"; done < /tmp/mutant_all.txt || true)
data=$(grep -vxF -f <(printf '%s\n' "$control") /tmp/mutant_all.txt || true)
half=$((count / 2))
drawn=$( { printf '%s\n' "$control" | shuf -n "$half" --random-source=<(yes "$seed");
           printf '%s\n' "$data" | shuf -n $((count - half)) --random-source=<(yes "$seed"); } )

[[ -f $table ]] || printf 'id\tfile\tline\tunit\told\tnew\ttest\n' > "$table"
next=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//") + 1 ))
for loc in $drawn; do
  f=${loc%%:*} n=${loc##*:}
  grep -qP "\t$f\t$n\t" "$table" && continue
  python3 dv/mutants/mutate.py "$f" "$n" "M$(printf '%02d' "$next")" >> "$table" && next=$((next + 1))
done
