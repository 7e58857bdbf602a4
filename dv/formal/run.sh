#!/usr/bin/env bash
# =============================================================================
# run.sh : run every SymbiYosys proof and report one line each
# =============================================================================

set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1" || exit 1
build=$(cd "$1" && pwd)
status=0

command -v sby > /dev/null || { echo "FAIL  sby not found"; exit 1; }
export TMPDIR=/tmp

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
# The result is taken from the sby summary only. Anything but PASS, including
# a timeout or an unreadable log, counts as a failure.
prove() {
  local sby=$1 name work mode depth engine result seconds how
  name=$(basename "$sby" .sby)
  work=$build/$name
  mode=$(sed -n 's/^mode *//p' "$sby")
  depth=$(sed -n 's/^depth *//p' "$sby")
  engine=$(sed -n '/^\[engines\]/{n;p}' "$sby")

  (cd "$here" && sby -f -d "$work" "$name.sby") > "$build/$name.log" 2>&1

  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$build/$name.log" | tail -1)
  seconds=$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: .*(\([0-9]*\))/\1/p' \
    "$build/$name.log" | tail -1)

  case "$mode" in
    bmc) how="bmc depth ${depth}" ;;
    cover) how="cover depth ${depth}" ;;
    prove)
      case "$engine" in
        smtbmc*) how="k-induction depth ${depth:-20}" ;;
        *) how="unbounded (${engine})" ;;
      esac
      ;;
    *) how="mode ${mode:-unknown}" ;;
  esac

  if [ "$result" = PASS ]; then
    printf 'PASS  %-14s %-34s %s s\n' "$name" "$how" "${seconds:-?}"
    return 0
  fi
  printf 'FAIL  %-14s %-34s %s (log %s)\n' "$name" "$how" "${result:-no result}" \
    "$build/$name.log"
  return 1
}

# -----------------------------------------------------------------------------
# Every proof
# -----------------------------------------------------------------------------
for sby in "$here"/fv_*.sby; do
  prove "$sby" || status=1
done

exit $status
