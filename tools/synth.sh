#!/usr/bin/env bash
# synth.sh FILELIST TOP OUTDIR: synthesize one build at the slow corner
set -euo pipefail
command -v gatesyn >/dev/null || { echo "synth.sh: synthesis tool not found" >&2; exit 127; }
filelist=$1 top=$2 out=$3
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
mkdir -p "$out"
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib* \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  "$lib_dir"/fakeram7_256x256.lib "$lib_dir"/fakeram7_64x256.lib "$lib_dir"/fakeregfile_128x64.lib; do
  [ -e "$lib" ] || { echo "synth.sh: missing $lib" >&2; exit 1; }
  libs+=(--lib "$lib")
done
gatesyn --top "$top" "${libs[@]}" --threads "$(nproc)" --sdc syn/constraints.sdc --same-polarity \
  -o "$out/$top.v" -f "$filelist" 2>&1 | tee "$out/synth.log"
