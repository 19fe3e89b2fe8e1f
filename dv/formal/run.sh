#!/usr/bin/env bash
# Runs the scheduler's proofs and covers, the SEC-DED proof and the simulation twins; fails unless all pass.
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="$root/build/formal"
tasks=(bmc bmc_narrow cover)
seeds=(1 2 3 4)
secded=1

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift ;;
    --prove) tasks+=(prove) ;;
    --twins-only) tasks=(); secded=0 ;;
    *) echo "usage: $0 [--build DIR] [--prove] [--twins-only]" >&2; exit 2 ;;
  esac
  shift
done
mkdir -p "$build"
build="$(cd "$build" && pwd)"
failures=0

# PROOFS
cd "$root/dv/formal"
for task in "${tasks[@]+"${tasks[@]}"}"; do
  start=$(date +%s)
  sby -f --prefix "$build/gv_sched" gv_sched.sby "$task" >"$build/$task.log" 2>&1
  rc=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build/$task.log" | tail -1)
  elapsed=$(( $(date +%s) - start ))
  if [ "$rc" -eq 0 ] && [ "$result" = PASS ]; then
    echo "formal $task: PASS (${elapsed} s)"
  else
    echo "formal $task: ${result:-ERROR} (rc $rc, ${elapsed} s), see $build/$task.log"
    failures=$((failures + 1))
  fi
done

# SEC-DED DECODER, UNBOUNDED
if [ "$secded" -eq 1 ]; then
  start=$(date +%s)
  sby -f --prefix "$build/gv_secded" gv_secded.sby >"$build/secded.log" 2>&1
  rc=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build/secded.log" | tail -1)
  elapsed=$(( $(date +%s) - start ))
  if [ "$rc" -eq 0 ] && [ "$result" = PASS ]; then
    echo "formal secded: PASS (${elapsed} s)"
  else
    echo "formal secded: ${result:-ERROR} (rc $rc, ${elapsed} s), see $build/secded.log"
    failures=$((failures + 1))
  fi
fi

# SIMULATION TWINS
# Seeds 3 and 4 send most points to one bucket, so the store fills up.
cd "$root"
for seed in "${seeds[@]}"; do
  same=50
  [ "$seed" -gt 2 ] && same=90
  log="$build/sim_$seed.log"
  tools/sim.sh --build "$build/sim_$seed" --top tb_gv_sched_formal --seed "$seed" \
    -f dv/formal/gv_sched_formal.f --rand-init gv_sched --plusarg +points=600 \
    --plusarg "+same_bucket=$same" >"$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "twins seed $seed: PASS"
  else
    echo "twins seed $seed: FAIL (rc $rc), see $log"
    failures=$((failures + 1))
  fi
done

log="$build/sim_secded.log"
tools/sim.sh --build "$build/sim_secded" --top tb_gv_secded_formal --seed 1 \
  -f dv/formal/gv_secded_formal.f >"$log" 2>&1
rc=$?
if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
  echo "twins secded: PASS"
else
  echo "twins secded: FAIL (rc $rc), see $log"
  failures=$((failures + 1))
fi

[ "$failures" -eq 0 ] || { echo "$failures check(s) failed"; exit 1; }
echo "all checks passed"
