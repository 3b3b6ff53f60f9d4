#!/usr/bin/env bash
# elab.sh FILELIST TOP: read one build as synthesis does and refuse latches,
# combinational loops, undriven and multiply driven nets
set -euo pipefail
command -v gatesyn >/dev/null || { echo "elab.sh: synthesis tool not found" >&2; exit 127; }
filelist=$1 top=$2
ours=()
for model in rtl/common/macro_models/*.sv; do
  ours+=(--ours "$model")
done
exec gatesyn lint --top "$top" --rules chip --no-latches "${ours[@]}" -f "$filelist"
