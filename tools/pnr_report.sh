#!/usr/bin/env bash
# Checks the reports of one layout run and writes its summary.
set -euo pipefail

[ $# -eq 2 ] || { echo "usage: $0 WORK_HOME DESIGN" >&2; exit 2; }
work="$1"
design="$2"
reports="$work/reports/asap7/$design/base"
logs="$work/logs/asap7/$design/base"
results="$work/results/asap7/$design/base"
signoff="$reports/6_signoff.rpt"
problems=()

# REPORT FILES
for file in "$signoff" "$reports/6_finish.rpt" "$reports/5_route_drc.rpt" "$logs/5_2_route.log" \
  "$results/6_final.v" "$results/6_final.odb"; do
  [ -e "$file" ] || problems+=("$file is missing")
done
for section in "finish report_tns" "finish report_wns" "finish report_worst_slack" \
  "finish report_checks -path_delay max" "finish report_checks -path_delay min"; do
  grep -q "^$section\$" "$reports/6_finish.rpt" 2>/dev/null || problems+=("6_finish.rpt has no section '$section'")
done

# SLACK
for corner in WC BC; do
  for kind in setup hold; do
    line=$(grep "^slack $corner $kind " "$signoff" 2>/dev/null || true)
    if [ -z "$line" ]; then
      problems+=("6_signoff.rpt has no $kind slack at $corner")
      continue
    fi
    read -r _ _ _ _ worst _ total <<<"$line"
    if awk -v s="$worst" 'BEGIN { exit !(s >= 1e29) }'; then
      problems+=("no $kind path is timed at $corner")
    elif awk -v s="$worst" -v t="$total" 'BEGIN { exit !(s < 0 || t < 0) }'; then
      problems+=("$kind slack at $corner is negative (worst $worst ps, total $total ps)")
    fi
  done
done

# ROUTING
nets=$(grep '^nets ' "$signoff" 2>/dev/null || true)
if [ -z "$nets" ]; then
  problems+=("6_signoff.rpt has no net count")
else
  read -r _ total _ routed _ unrouted <<<"$nets"
  [ "$total" -gt 0 ] && [ "$unrouted" -eq 0 ] || problems+=("$unrouted of $total nets are not routed")
fi
drc=$(grep -c '^violation type' "$reports/5_route_drc.rpt" 2>/dev/null || true)
[ "${drc:-0}" -eq 0 ] || problems+=("the router left $drc DRC violations (5_route_drc.rpt)")
grep -q '^cells ' "$signoff" 2>/dev/null || problems+=("6_signoff.rpt has no cell count")

# SUMMARY
{
  echo "LAYOUT"
  cat "$signoff" 2>/dev/null || true
  echo "drc ${drc:-none}"
  echo
  echo "STEPS (wall time)"
  for log in "$logs"/[1-6]_*.log; do
    [ -e "$log" ] || continue
    elapsed=$(grep -h '^Elapsed time:' "$log" | tail -1 | awk '{print $3}' | sed 's/\[h:\]min:sec\.//')
    printf '%-28s %s\n' "$(basename "$log" .log)" "${elapsed:-none}"
  done
} >"$work/../summary.rpt"

if [ ${#problems[@]} -gt 0 ]; then
  printf 'layout report: %s\n' "${problems[@]}" >&2
  exit 1
fi
cat "$work/../summary.rpt"
