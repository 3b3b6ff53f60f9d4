#!/usr/bin/env bash
# synth.sh FILELIST TOP SDC OUTDIR [UNIT..]: synthesize one build at the slow
# corner and print its cells, area and worst slack before placement
set -euo pipefail
command -v gatesyn >/dev/null || { echo "synth.sh: synthesis tool not found" >&2; exit 127; }
filelist=$1 top=$2 sdc=$3 out=$4
shift 4
mkdir -p "$out"
rm -f "$out/$top.v" "$out/results.txt"
gatesyn --run-record "$out/run.json" "$(dirname "$0")/synth.tcl" "$filelist" "$top" "$sdc" "$out" "$@" \
  > "$out/synth.log" 2>&1 || { tail -n 20 "$out/synth.log" >&2; exit 1; }
[ -s "$out/$top.v" ] || { echo "synth.sh: no netlist written" >&2; exit 1; }
awk -v top="$top" '
  $1 == "cells" { cells = $2 }
  $1 == "area" { area = $2 }
  $1 == "worst" && $2 == "slack" { slack = $3 }
  END {
    if (cells == "" || area == "" || slack == "") { print "synth.sh: results incomplete" > "/dev/stderr"; exit 1 }
    printf "%s: %d cells, %.1f um2, worst slack before placement %s ps\n", top, cells, area, slack
  }' "$out/results.txt" | tee "$out/summary.txt"
