#!/usr/bin/env bash
# pnr.sh NETLIST MODULE WORKDIR [TARGET]: lay out one module of a synthesized
# netlist with the stock flow, the layout tool standing in for OpenROAD. The
# default target ends at the final reports, without the GDS merge.
set -euo pipefail
command -v laypnr >/dev/null || { echo "pnr.sh: layout tool not found" >&2; exit 127; }
netlist=$(realpath "$1") module=$2 work=$3 target=${4:-}
[ -f "$netlist" ] || { echo "pnr.sh: no netlist $1" >&2; exit 1; }
mkdir -p "$work"
work=$(realpath "$work")
target=${target:-$work/logs/asap7/$module/base/6_report.log}
exec make -C "$work" -f "${FLOW_HOME:?FLOW_HOME is not set}/Makefile" \
  DESIGN_CONFIG="$(realpath pnr/config.mk)" \
  DESIGN_NAME="$module" \
  SYNTH_NETLIST_FILES="$netlist" \
  WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v laypnr)" \
  "$target" > "$work/flow.log" 2>&1
