#!/usr/bin/env bash
# Compiles and runs one testbench in Poppy, or in Verilator with --verilator.
set -euo pipefail

usage() {
  echo "usage: $0 [--verilator] [--coverage] --build DIR --top TOP --seed N [-f FILELIST]... [--define NAME[=VALUE]]..." >&2
  echo "          [--rand-init MODULE] [--plusarg +ARG]..." >&2
  exit 2
}

simulator=poppy
coverage=0
build=""
top=""
seed=1
rand_module=""
filelists=()
defines=()
plusargs=()

while [ $# -gt 0 ]; do
  case "$1" in
    --verilator) simulator=verilator ;;
    --coverage) coverage=1 ;;
    --build) build="$2"; shift ;;
    --top) top="$2"; shift ;;
    --seed) seed="$2"; shift ;;
    -f) filelists+=("$2"); shift ;;
    --define) defines+=("$2"); shift ;;
    --rand-init) rand_module="$2"; shift ;;
    --plusarg) plusargs+=("$2"); shift ;;
    *) usage ;;
  esac
  shift
done
[ -n "$build" ] && [ -n "$top" ] && [ ${#filelists[@]} -gt 0 ] || usage
mkdir -p "$build"

if [ "$simulator" = poppy ]; then
  args=(sim --top "$top" --seed "$seed" --cache "$build/cache")
  for list in "${filelists[@]}"; do args+=(-F "$list"); done
  for define in "${defines[@]}"; do args+=("+define+$define"); done
  if [ -n "$rand_module" ]; then
    args+=("--two-state=random:$seed" --two-state-module "$rand_module")
  fi
  # One thread unless SIM_THREADS says otherwise (0 for Poppy's own count), since the runners start
  # one case per core and Poppy's extra threads then cost CPU without saving wall time.
  threads="${SIM_THREADS:-1}"
  [ "$threads" = 0 ] || args+=(--threads "$threads" --build-threads "$threads")
  exec poppy "${args[@]}" "${plusargs[@]}"
fi

# Verilator stands in where line and branch coverage are needed.
args=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module "$top" -Mdir "$build/obj"
      -O2 --x-assign unique --x-initial unique -j "${SIM_BUILD_JOBS:-0}")
# Verilator's C++ compiles at -O1 (-O0 for code run once), which takes about 40 percent
# less compile time than the default -Os and runs as fast.
args+=(-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
[ "$coverage" = 1 ] && args+=(--coverage-line --coverage-user)
for list in "${filelists[@]}"; do args+=(-F "$list"); done
for define in "${defines[@]}"; do args+=("+define+$define"); done
verilator "${args[@]}" >"$build/verilator_build.log" 2>&1 || { tail -40 "$build/verilator_build.log" >&2; exit 1; }
run=("$build/obj/V$top" "+verilator+seed+$seed" "+verilator+rand+reset+2" "+verilator+error+limit+1000")
[ "$coverage" = 1 ] && run+=("+verilator+coverage+file+$build/coverage.dat")
exec "${run[@]}" "${plusargs[@]}"
