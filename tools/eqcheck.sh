#!/usr/bin/env bash
# eqcheck.sh FILELIST TOP NETLIST WORKDIR [HINTS]: prove a netlist of TOP
# equal to its RTL, with the synthesis stages in HINTS to guide the search;
# only exit 0 is a pass
set -euo pipefail
for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck.sh: $tool not found" >&2; exit 127; }
done
filelist=$1 top=$2 netlist=$3 work=$4 hints=${5:-}
[ -f "$netlist" ] || { echo "eqcheck.sh: no netlist $netlist" >&2; exit 1; }

# Inputs one folder below the job, as real files
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
if [ -n "$hints" ]; then
  [ -d "$hints" ] || { echo "eqcheck.sh: no hints folder $hints" >&2; exit 1; }
  cp -r "$hints" "$work/in/hints"
fi

# The checker pairs registers only from a known state, so both sides start
# from the synchronous reset (active high), held for EQ_RESET_CYCLES.
# EQ_RESET= leaves it unnamed.
reset=${EQ_RESET-rst}
reset_cycles=${EQ_RESET_CYCLES:-2}

# Cells and macros
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=()
macro_libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib* \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  "$lib_dir"/fakeram7_256x256.lib "$lib_dir"/fakeram7_64x256.lib "$lib_dir"/fakeregfile_128x64.lib; do
  [ -e "$lib" ] || { echo "eqcheck.sh: missing $lib" >&2; exit 1; }
  libs+=("'$lib'")
  case $lib in */fake*) macro_libs+=(--lib "$lib") ;; esac
done

# Reference, with the macros as boxes
gatesyn ref --top "$top" "${macro_libs[@]}" -o "$work/in/ref.v" --findings "$work/in/ref.found" \
  -f "$filelist" > "$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log" >&2; exit 1; }

# Where the RTL leaves values open (reads past an end, undriven bits), any
# value of the netlist there is accepted, and the job says so
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  [ -z "$reset" ] || printf 'reset: {%s: 1}\nreset_cycles: %s\n' "$reset" "$reset_cycles"
  [ -z "$hints" ] || echo "hints: ['in/hints']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: ${EQ_BUDGET_S:-2700}"
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep -m1 "Verdict:" eqcheck.log | sed "s/^.*Verdict: /$top: /" || echo "$top: no verdict"
exit $status
