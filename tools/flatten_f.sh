#!/usr/bin/env bash
# Prints the source files of a -F file list, paths relative to the working directory.
set -euo pipefail

expand() {
  local list="$1" dir line
  dir=$(dirname "$list")
  while IFS= read -r line || [ -n "$line" ]; do
    line="${line%%//*}"
    line="$(echo "$line" | xargs)"
    case "$line" in
      "") ;;
      -F\ *) expand "$dir/${line#-F }" ;;
      +incdir+*|-I*) ;;
      *) realpath --relative-to=. "$dir/$line" ;;
    esac
  done <"$list"
}

expand "$1" | tr '\n' ' '
