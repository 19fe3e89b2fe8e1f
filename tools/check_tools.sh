#!/usr/bin/env bash
# Fails when a tool that the checks call is not installed.
set -euo pipefail

missing=0
for tool in gatesyn poppy verilator verilator_coverage slang sby yosys yosys-abc yosys-smtbmc boolector bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "required tool $tool is not installed"
    missing=1
  fi
done
exit "$missing"
