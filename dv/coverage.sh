#!/usr/bin/env bash
# =============================================================================
# coverage.sh : merge coverage data and check line, branch and cover points
# =============================================================================
# Usage: dv/coverage.sh DATA_DIR OUT_DIR
set -euo pipefail
data=$1
out=$2
min_line=90
min_branch=90
exclusions=dv/cov/exclusions.txt
gaps=dv/cov/gaps.txt
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Merge
# -----------------------------------------------------------------------------
mapfile -t dats < <(find "$data" -name '*.dat' | sort)
(( ${#dats[@]} )) || { echo "error: no coverage data under $data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "error: verilator_coverage merge failed"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "error: verilator_coverage --write-info failed"; exit 1; }

# The cover-point lists are optional until dv/cov exists, then required
if [[ -d dv/cov ]]; then
  for f in dv/cov/cou_cov.f "$exclusions" "$gaps"; do
    [[ -f $f ]] || { echo "error: $f is missing"; exit 1; }
  done
else
  exclusions=/dev/null
  gaps=/dev/null
fi

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
# Every point of the merged file is one record of \001key\002value fields.
# Line and branch points cover their own line and the source lines in S, as
# verilator_coverage --write-info counts them. Branch arms are the points of
# type branch and the line points named if, elsif, else or case. Cover points
# are the user and covergroup points: a cover property is named module.label,
# or file:line without a label, and a covergroup bin by its path.
awk -v excl="$exclusions" -v gapf="$gaps" -v min_line="$min_line" \
    -v min_branch="$min_branch" -v cover_out="$out/cover_points.txt" '
function fail(msg) { print "error: " msg; bad = 1 }
function excluded(file, line,    i) {
  if (file in whole) return 1
  for (i = 1; i <= nrange; i++)
    if (rfile[i] == file && line >= rlo[i] && line <= rhi[i]) return 1
  return 0
}
BEGIN {
  while ((getline entry < excl) > 0) {
    if (entry ~ /^[[:space:]]*(#.*)?$/) continue
    if (entry !~ /#[[:space:]]*[^[:space:]]/) { fail("exclusion without a reason: " entry); continue }
    reason = entry; sub(/^[^#]*#[[:space:]]*/, "", reason)
    spec = entry; sub(/[[:space:]]*#.*/, "", spec); gsub(/^[[:space:]]+/, "", spec)
    if (spec !~ /^rtl\/[A-Za-z0-9_]+\.sv(:[0-9]+(-[0-9]+)?)?$/) { fail("unparsed exclusion: " entry); continue }
    n = split(spec, part, ":")
    if (system("test -f " part[1]) != 0) { fail("exclusion names a missing file: " part[1]); continue }
    if (n == 1) whole[part[1]] = 1
    else {
      nrange++; rfile[nrange] = part[1]
      split(part[2], bound, "-"); rlo[nrange] = bound[1]; rhi[nrange] = (2 in bound) ? bound[2] : bound[1]
      delete bound
    }
    exclusion_text[++nexcl] = sprintf("  %-40s %s", spec, reason)
  }
  while ((getline entry < gapf) > 0) {
    if (entry ~ /^[[:space:]]*(#.*)?$/) continue
    if (entry !~ /#[[:space:]]*[^[:space:]]/) { fail("gap without a reason: " entry); continue }
    name = entry; sub(/[[:space:]]*#.*/, "", name); gsub(/[[:space:]]/, "", name)
    gap[name] = 1
  }
}
/^C / {
  rec = $0; sub(/^C '\''/, "", rec); count = rec; sub(/.*'\'' /, "", count); sub(/'\'' [0-9]+$/, "", rec)
  n = split(rec, field, "\001")
  delete kv
  for (i = 2; i <= n; i++) { split(field[i], pair, "\002"); kv[pair[1]] = pair[2] }
  type = kv["t"]; file = kv["f"]; line = kv["l"]
  if (type == "user" || type == "covergroup") {
    module = kv["page"]; sub(/^v_[a-z]+\//, "", module)
    if (type == "covergroup") name = kv["h"]
    else if (kv["o"] == "cover") name = file ":" line
    else { name = module "." kv["o"]; label[name] = kv["o"] }
    hits[name] += count
    next
  }
  if (file !~ /^rtl\//) next
  if (type != "line" && type != "branch") { fail("unknown point type " type " in " file); next }
  if (type == "branch" || kv["o"] ~ /^(if|elsif|else|case)$/) {
    key = file SUBSEP line SUBSEP kv["n"] SUBSEP kv["o"]
    if (excluded(file, line)) skipped_branch[key] = 1
    else { arm[key] += count; arm_file[key] = file }
  }
  if (type == "line" || ("S" in kv)) {
    spans = ("S" in kv) ? kv["S"] "," line : line
    ns = split(spans, span, ",")
    for (j = 1; j <= ns; j++) {
      split(span[j], bound, "-"); hi = (2 in bound) ? bound[2] : bound[1]
      for (k = bound[1]; k <= hi; k++) {
        if (excluded(file, k)) { skipped_line[file SUBSEP k] = 1; continue }
        lkey = file SUBSEP k; lines[lkey] += count; line_file[lkey] = file
      }
      delete bound
    }
  }
}
END {
  for (key in lines) { f = line_file[key]; lt[f]++; if (lines[key] > 0) lh[f]++; files[f] = 1 }
  for (key in arm) { f = arm_file[key]; bt[f]++; if (arm[key] > 0) bh[f]++; files[f] = 1 }
  printf "%-32s %15s %8s %15s %8s\n", "File", "Lines", "%", "Branches", "%"
  for (f in files) {
    nfiles++; TL += lt[f]; HL += lh[f]; TB += bt[f]; HB += bh[f]
    printf "%-32s %7d / %5d %7.1f %7d / %5d %7.1f\n", f, lh[f], lt[f], lt[f] ? 100 * lh[f] / lt[f] : 100, bh[f], bt[f], bt[f] ? 100 * bh[f] / bt[f] : 100 | "sort"
  }
  close("sort")
  if (nfiles == 0) fail("no rtl/ points in the coverage data")
  pl = TL ? 100 * HL / TL : 0; pb = TB ? 100 * HB / TB : 0
  printf "%-32s %7d / %5d %7.1f %7d / %5d %7.1f\n\n", "Total rtl/", HL, TL, pl, HB, TB, pb
  for (key in skipped_line) nsl++
  for (key in skipped_branch) nsb++
  printf "Excluded: %d lines and %d branch arms by %d entries\n", nsl, nsb, nexcl
  for (i = 1; i <= nexcl; i++) print exclusion_text[i]
  if (pl < min_line) fail(sprintf("line coverage %.1f%% is below %d%%", pl, min_line))
  if (pb < min_branch) fail(sprintf("branch coverage %.1f%% is below %d%%", pb, min_branch))

  # A gap may name a cover property by its label alone where that is unique
  for (name in label) labels[label[name]]++
  for (name in label) if (labels[label[name]] == 1 && (label[name] in gap)) { gap[name] = 1; delete gap[label[name]] }

  for (name in hits) npoints++
  printf "\nCover points: %d\n", npoints
  for (name in hits) {
    if (hits[name] > 0 && (name in gap)) status = "listed as a gap but hit"
    else if (hits[name] > 0) status = "hit"
    else if (name in gap) status = "known gap"
    else status = "never hit"
    printf "  %-56s %10d  %s\n", name, hits[name], status | "sort | tee " cover_out
    if (status == "never hit" || status ~ /^listed/) problem[name] = status
  }
  close("sort | tee " cover_out)
  for (name in problem) fail("cover point " name ": " problem[name])
  for (name in gap) if (!(name in hits)) fail("gap names no cover point: " name)
  exit bad
}' "$out/merged.dat" | tee "$out/report.txt" && status=0 || status=1
(( status == 0 )) && echo "coverage: PASS" || echo "coverage: FAIL"
exit "$status"
