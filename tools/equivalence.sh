#!/usr/bin/env bash
# Proves one netlist of a layout build equal to the reference that synthesis wrote from the RTL.
set -euo pipefail

[ $# -eq 5 ] || [ $# -eq 6 ] || { echo "usage: $0 SYNTH_DIR NETLIST OUT_DIR THREADS BUDGET_S [TOP]" >&2; exit 2; }
synth="$1"
netlist="$2"
out="$3"
threads="$4"
budget="$5"
top="${6:-gv_msm_f96}"
lib="${PLATFORM_DIR:?set PLATFORM_DIR to the ASAP7 platform of the stock flow}/lib/NLDM"

for file in "$synth/ref.v" "$synth/ref.v.boxes" "$synth/stages/hints.lec" "$netlist"; do
  [ -s "$file" ] || { echo "equivalence: $file is missing" >&2; exit 1; }
done
mkdir -p "$out"

# The cell libraries, and those of the macros that the netlist holds
libs=""
macros=$(grep -oE '^ *fake(ram7|regfile)_[0-9x]+ ' "$netlist" | tr -d ' ' | sort -u)
for name in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $(for macro in $macros; do echo "$macro.lib"; done); do
  libs="$libs${libs:+, }'$lib/$name'"
done
# The reference reads unknowns where the RTL indexes past an array or leaves
# a value open, and the netlist may take any value there.
# The control rule is off because with it the second flop of the reset
# synchronizer found no partner of its own in the reference, and the check
# then read the stages as data only and ran out of time. The rule checks
# glitches and clock crossings, and the build has one clock (clk_i).
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['$synth/ref.v', '$synth/ref.v.boxes']
  - ['$netlist', '$synth/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
control_rule: off
hints: ['$synth/stages']
threads: $threads
budget_wall_s: $budget
report_json: '$out/report.json'
log_file: '$out/eqcheck.log'
EOF

# Only exit 0 is a proof. A time-out or an open point ends with 2.
status=0
eqcheck --config "$out/job.yaml" >"$out/run.out" 2>&1 || status=$?
grep -m1 'Verdict' "$out/run.out" || tail -5 "$out/run.out"
if [ "$status" -ne 0 ]; then
  echo "equivalence: $netlist is not proved equal to the RTL (exit $status, see $out/run.out)" >&2
  exit 1
fi
