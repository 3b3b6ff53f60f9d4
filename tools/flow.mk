# Tool commands of the flow. The rest of the project names only the
# variables below.

SIM_RUN := tools/sim.sh
# One simulator thread per test: the runners start one test per job
export SIM_THREADS ?= 1
ELAB_RUN := tools/elab.sh
TOOL_VERSIONS := tools/versions.sh
SYNTH_RUN := tools/synth.sh
SIM_BUILD := tools/sim_build.sh
SYNTH_REPORT := tools/synth_report.tcl
UNIT_TIMING := gatesyn tools/unit_timing.tcl
SYNTH_TOOL := gatesyn
PNR_RUN := tools/pnr.sh
EQUIV_RUN := tools/eqcheck.sh
UNIT_STAGES := gatesyn tools/synth_part.tcl
SYNTH_UNIT := gatesyn tools/synth_unit.tcl
GATE_SIM_RUN := tools/gate_sim.sh
