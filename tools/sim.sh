#!/usr/bin/env bash
# sim.sh FILELIST TOP SEED [plusargs...]: compile and run one test.
# SIM_RANDOM_INIT=SEED:MODULE starts MODULE from random two-state values.
# SIM_THREADS=N caps the simulator's threads per test (its default is one
# per core, which oversubscribes the machine when many tests run at once).
set -euo pipefail
command -v poppy >/dev/null || { echo "sim.sh: simulator not found" >&2; exit 127; }
filelist=$1 top=$2 seed=$3
shift 3
init=()
if [ -n "${SIM_RANDOM_INIT:-}" ]; then
  init=(--two-state="random:${SIM_RANDOM_INIT%%:*}" --two-state-module "${SIM_RANDOM_INIT#*:}")
fi
threads=()
[ -n "${SIM_THREADS:-}" ] && threads=(--threads "$SIM_THREADS")
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" "${init[@]}" "${threads[@]}" "$@"
