#!/usr/bin/env bash
# sim.sh FILELIST TOP SEED [plusargs...]: compile and run one test
set -euo pipefail
command -v poppy >/dev/null || { echo "sim.sh: simulator not found" >&2; exit 127; }
filelist=$1 top=$2 seed=$3
shift 3
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" "$@"
