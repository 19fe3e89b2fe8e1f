#!/usr/bin/env bash
# Runs a testbench on a netlist of a layout build in Poppy, with the ASAP7 cell models and from unknown state.
set -euo pipefail

usage() {
  echo "usage: $0 --netlist FILE --top TB --build DIR [--rtl FILELIST] [--case CASE.json]" >&2
  exit 2
}

netlist=""
top=""
build=""
case_file=""
rtl=rtl/gv_msm.f
while [ $# -gt 0 ]; do
  case "$1" in
    --netlist) netlist="$2"; shift ;;
    --top) top="$2"; shift ;;
    --build) build="$2"; shift ;;
    --case) case_file="$2"; shift ;;
    --rtl) rtl="$2"; shift ;;
    *) usage ;;
  esac
  shift
done
[ -n "$netlist" ] && [ -n "$top" ] && [ -n "$build" ] || usage
[ -s "$netlist" ] || { echo "gate_sim: netlist $netlist is missing" >&2; exit 1; }
platform="${PLATFORM_DIR:?set PLATFORM_DIR to the ASAP7 platform of the stock flow}"
cells="$platform/verilog/stdcell"
mkdir -p "$build"

# SOURCES
# The packages of the RTL file list, in its order, for the testbench.
sources=($(grep -E '_pkg\.sv$' "$rtl" | sed "s|^|$(dirname "$rtl")/|"))
for macro in $(grep -oE '^ *fake(ram7|regfile)_[0-9x]+ ' "$netlist" | tr -d ' ' | sort -u); do
  sources+=("rtl/lib/asap7/$macro.sv")
done
sources+=("$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" "$netlist")
args=(sim --top "$top" -nospecify --cache "$build/cache" -Irtl/include)

# CASE
kind=""
[ -z "$case_file" ] || kind=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("kind", "msm"))' "$case_file")
if [ "$kind" = ntt ]; then
  python3 dv/model/gen_ntt_case.py "$case_file" "$build/data" >"$build/gen.log" 2>&1 \
    || { tail -20 "$build/gen.log" >&2; exit 1; }
  read -r field sub < <(python3 -c 'import json, sys
build = json.load(open(sys.argv[1]))["build"]
print(build["field_bits"], build["sub_log_max"])' "$case_file")
  sources+=(dv/tb/tb_axi_mem.sv dv/tb/ntt/tb_ntt_harness.sv dv/tb/ntt/tb_gv_ntt.sv dv/tb/ntt/tb_ntt_regs.c)
  args+=(-Idv/tb/ntt +define+GV_NETLIST "+define+GV_NTT_FIELD_BITS=$field" "+define+GV_NTT_SUB_LOG_MAX=$sub"
         "+case=$build/data/case.txt")
elif [ -n "$case_file" ]; then
  python3 dv/model/gen_case.py "$case_file" "$build/data" >"$build/gen.log" 2>&1 \
    || { tail -20 "$build/gen.log" >&2; exit 1; }
  read -r curve window batch < <(python3 -c 'import json, sys
build = json.load(open(sys.argv[1]))["build"]
print(build["curve"], build["window_bits"], build["batch_max"])' "$case_file")
  sources+=(dv/tb/tb_axi_mem.sv dv/tb/tb_gv_harness.sv dv/tb/tb_gv_msm.sv dv/tb/tb_regs.c)
  args+=(+define+GV_NETLIST "+define+GV_CURVE=$curve" "+define+GV_WINDOW_BITS=$window"
         "+define+GV_BATCH_MAX=$batch" "+case=$build/data/case.txt")
else
  tb=$(ls dv/tb/"$top".sv dv/tb/*/"$top".sv 2>/dev/null | head -1 || true)
  [ -n "$tb" ] || { echo "gate_sim: no testbench $top.sv in dv/tb" >&2; exit 1; }
  sources+=("$tb")
fi

# RUN
start=$(date +%s)
status=0
poppy "${args[@]}" "${sources[@]}" >"$build/sim.log" 2>&1 || status=$?
echo "run time $(( $(date +%s) - start )) s" >"$build/time.rpt"
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$build/sim.log"; then
  grep -E 'ERROR|TEST FAILED|[Ee]rror' "$build/sim.log" | head -20 >&2 || true
  echo "gate_sim: $top on $netlist failed (exit $status, see $build/sim.log)" >&2
  exit 1
fi
echo "gate_sim: $top on $netlist passed in $(cat "$build/time.rpt" | cut -d' ' -f3) s"
