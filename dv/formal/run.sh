#!/usr/bin/env bash
# Runs the proofs of the scheduler, the SEC-DED decoder and the NTT reorder buffer, transposer, landing buffer and
# write buffer side by side, then the simulation twins; fails unless all pass.
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="$root/build/formal"
# Each job is a .sby file and one of its tasks, or the file alone where it has none. The longest
# start first, so that no long task is left to run alone at the end.
jobs=(gv_sched.sby:bmc_narrow_conserve ntt/gv_ntt_store.sby:bmc_rest gv_sched.sby:cover gv_sched.sby:bmc_conserve
      ntt/gv_ntt_store.sby:bmc_beats ntt/gv_ntt_land.sby:bmc_order ntt/gv_ntt_reorder.sby:bmc_flush
      ntt/gv_ntt_land.sby:bmc_marker ntt/gv_ntt_store.sby:bmc_address ntt/gv_ntt_xpose.sby:bmc_flush
      ntt/gv_ntt_reorder.sby:bmc ntt/gv_ntt_xpose.sby:bmc_square gv_sched.sby:bmc_narrow_batch gv_sched.sby:bmc_batch
      gv_sched.sby:bmc_fair ntt/gv_ntt_land.sby:bmc_rest ntt/gv_ntt_xpose.sby:bmc ntt/gv_ntt_store.sby:cover
      ntt/gv_ntt_land.sby:cover gv_sched.sby:bmc_narrow_progress gv_sched.sby:bmc_progress ntt/gv_ntt_xpose.sby:cover
      gv_secded.sby:check ntt/gv_ntt_reorder.sby:cover)
seeds=(1 2 3 4)
twins=1

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift ;;
    --prove) jobs+=(gv_sched.sby:prove gv_secded.sby:induction) ;;
    --twins-only) jobs=() ;;
    --proofs-only) twins=0 ;;
    *) echo "usage: $0 [--build DIR] [--prove] [--twins-only] [--proofs-only]" >&2; exit 2 ;;
  esac
  shift
done
mkdir -p "$build" "$build/ntt"
build="$(cd "$build" && pwd)"
failures=0

# PROOFS
# FORMAL_JOBS proofs run side by side, one per core unless set.
cd "$root/dv/formal"
max_jobs="${FORMAL_JOBS:-$(nproc)}"
running=0
for job in "${jobs[@]+"${jobs[@]}"}"; do
  if [ "$running" -ge "$max_jobs" ]; then
    wait -n || failures=$((failures + 1))
    running=$((running - 1))
  fi
  file="${job%%:*}"
  task=""
  [ "$file" = "$job" ] || task="${job#*:}"
  name="${file%.sby}${task:+_$task}"
  (
    start=$(date +%s)
    # One work folder per task, so that parallel tasks of one file do not share a status database.
    sby -f -d "$build/$name" "$file" ${task:+"$task"} >"$build/$name.log" 2>&1
    rc=$?
    result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build/$name.log" | tail -1)
    cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$build/$name.log" | tail -1)
    elapsed=$(( $(date +%s) - start ))
    if [ "$rc" -eq 0 ] && [ "$result" = PASS ]; then
      echo "formal $name: PASS (${elapsed} s, ${cpu:-?} s CPU)"
    else
      echo "formal $name: ${result:-ERROR} (rc $rc, ${elapsed} s), see $build/$name.log"
      exit 1
    fi
  ) &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || failures=$((failures + 1))
  running=$((running - 1))
done

# SIMULATION TWINS
# run_twin NAME LOG SIM_ARGS... runs one twin in the simulator and counts a failure.
run_twin() {
  local name="$1" log="$2"
  shift 2
  tools/sim.sh "$@" >"$log" 2>&1
  local rc=$?
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "twins $name: PASS"
  else
    echo "twins $name: FAIL (rc $rc), see $log"
    failures=$((failures + 1))
  fi
}

# Seeds 3 and 4 send most points to one bucket, so the store fills up, and
# seeds 2 and 4 run the fair environment of the progress bounds.
cd "$root"
[ "$twins" -eq 1 ] || seeds=()
for seed in "${seeds[@]+"${seeds[@]}"}"; do
  same=50
  [ "$seed" -gt 2 ] && same=90
  fair=()
  [ $((seed % 2)) -eq 0 ] && fair=(--define GV_FORMAL_FAIR)
  run_twin "seed $seed" "$build/sim_$seed.log" --build "$build/sim_$seed" --top tb_gv_sched_formal \
    --seed "$seed" -f dv/formal/gv_sched_formal.f --rand-init gv_sched --plusarg +points=600 \
    --plusarg "+same_bucket=$same" "${fair[@]+"${fair[@]}"}"
done

if [ "$twins" -eq 1 ]; then
  run_twin secded "$build/sim_secded.log" --build "$build/sim_secded" --top tb_gv_secded_formal \
    --seed 1 -f dv/formal/gv_secded_formal.f
  for seed in 1 2; do
    run_twin "ntt land seed $seed" "$build/ntt/sim_land_$seed.log" --build "$build/ntt/sim_land" \
      --top tb_gv_ntt_land_twin --seed "$seed" -f dv/formal/ntt/gv_ntt_land_twin.f --rand-init gv_ntt_fetch_land
    run_twin "ntt store seed $seed" "$build/ntt/sim_store_$seed.log" --build "$build/ntt/sim_store" \
      --top tb_gv_ntt_store_twin --seed "$seed" -f dv/formal/ntt/gv_ntt_store_twin.f --rand-init gv_ntt_store
    run_twin "ntt reorder seed $seed" "$build/ntt/sim_reorder_$seed.log" --build "$build/ntt/sim_reorder" \
      --top tb_gv_ntt_reorder_twin --seed "$seed" -f dv/formal/ntt/gv_ntt_reorder_twin.f --rand-init gv_ntt_core_reorder
    run_twin "ntt xpose seed $seed" "$build/ntt/sim_xpose_$seed.log" --build "$build/ntt/sim_xpose" \
      --top tb_gv_ntt_xpose_twin --seed "$seed" -f dv/formal/ntt/gv_ntt_xpose_twin.f --rand-init gv_ntt_xpose
  done
fi

[ "$failures" -eq 0 ] || { echo "$failures check(s) failed"; exit 1; }
echo "all checks passed"
