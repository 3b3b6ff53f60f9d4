#!/usr/bin/env bash
# internal_timing.sh NETLIST MODULE WORKDIR: time a finished layout of the
# stock flow again, with the layout tool standing in for OpenROAD, and write
# its worst register to register paths at each corner (pnr/internal.tcl)
set -euo pipefail
command -v laypnr >/dev/null || { echo "internal_timing.sh: layout tool not found" >&2; exit 127; }
netlist=$(realpath "$1") module=$2 work=$(realpath "$3")
vars=$work/objects/asap7/$module/base/vars.sh
make -C "$work" -f "${FLOW_HOME:?FLOW_HOME is not set}/Makefile" \
  DESIGN_CONFIG="$(realpath pnr/config.mk)" DESIGN_NAME="$module" \
  SYNTH_NETLIST_FILES="$netlist" WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" \
  vars > "$work/internal.log" 2>&1
script=$(realpath pnr/internal.tcl)
cd "$FLOW_HOME"
set -a
# shellcheck disable=SC1090
source "$vars"
set +a
laypnr -exit -no_init -threads 2 -no_splash "$script" >> "$work/internal.log" 2>&1
