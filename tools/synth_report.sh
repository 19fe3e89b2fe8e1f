#!/usr/bin/env bash
# Checks that one synthesis run left every report, then writes its summary.
set -euo pipefail

usage() {
  echo "usage: $0 DIR LOG INSTANCE..." >&2
  exit 2
}
[ $# -ge 2 ] || usage
dir="$1"
log="$2"
shift 2

problems=()

# REPORT FILES
for report in results cells memories estimate paths endpoints drv units unit_paths macros time; do
  [ -s "$dir/$report.rpt" ] || problems+=("report $dir/$report.rpt is missing or empty")
done
[ -s "$dir/netlist.v" ] || problems+=("netlist $dir/netlist.v is missing or empty")

estimate=$(grep -m1 '\[FLOW-040\]' "$log" || true)
[ -n "$estimate" ] || problems+=("the log $log has no layout estimate (FLOW-040)")

wns=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$dir/results.rpt" 2>/dev/null || true)
case "$wns" in
  "" | none) problems+=("results.rpt gives no worst slack") ;;
esac

for instance in "$@"; do
  grep -q "^$instance " "$dir/units.rpt" 2>/dev/null || problems+=("units.rpt has no line for $instance")
done

paths=$(grep -c '^Endpoint' "$dir/paths.rpt" 2>/dev/null || true)
[ "${paths:-0}" -ge 10 ] || problems+=("paths.rpt holds ${paths:-0} paths, not 10")

# SUMMARY
{
  echo "DESIGN"
  cat "$dir/time.rpt" 2>/dev/null || true
  sed -n 's/^Note: \[FLOW-040\] /estimate: /p' "$log" | head -1
  grep -E '^(cells|registers|area|worst slack|total negative slack)' "$dir/results.rpt" || true
  echo
  echo "UNITS (netlist timing, ideal clock)"
  cat "$dir/units.rpt" 2>/dev/null || true
  echo
  echo "TEN WORST ENDPOINTS"
  grep '^Endpoint' "$dir/endpoints.rpt" 2>/dev/null | head -10 || true
  echo
  echo "MACROS PER INSTANCE"
  cat "$dir/macros.rpt" 2>/dev/null || true
  echo
  echo "ARRAYS IN FLOPS"
  cat "$dir/memories.rpt" 2>/dev/null || true
} >"$dir/summary.rpt"

if [ ${#problems[@]} -gt 0 ]; then
  printf 'synthesis report: %s\n' "${problems[@]}" >&2
  exit 1
fi

cat "$dir/summary.rpt"
if [[ "$estimate" != *" is met "* ]] || awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
  echo "timing is not met in $dir (see summary.rpt and paths.rpt)" >&2
  exit 1
fi
