#!/usr/bin/env bash
# gate_sim.sh NETLIST FILELIST TOP SEED [plusargs..]: run a testbench on a
# gate netlist from unknown state, with the kit's cell models and no delays.
# SIM_THREADS=N caps the simulator's threads, as in sim.sh
set -euo pipefail
command -v poppy >/dev/null || { echo "gate_sim.sh: simulator not found" >&2; exit 127; }
netlist=$1 filelist=$2 top=$3 seed=$4
shift 4
[ -f "$netlist" ] || { echo "gate_sim.sh: no netlist $netlist" >&2; exit 1; }
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
models=()
for model in "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells"/empty.v; do
  [ -e "$model" ] || { echo "gate_sim.sh: missing $model" >&2; exit 1; }
  models+=("$model")
done
threads=()
[ -n "${SIM_THREADS:-}" ] && threads=(--threads "$SIM_THREADS")
exec poppy sim -nospecify --timescale 1ns/1ps "$netlist" "${models[@]}" -f "$filelist" \
  --top "$top" --seed "$seed" "${threads[@]}" "$@"
