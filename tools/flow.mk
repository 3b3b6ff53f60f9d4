# Tool commands of the flow. The rest of the project names only the
# variables below.

SIM ?= poppy sim
SIM_SEED_OPT = --seed
SIM_TOP_OPT = --top

ELAB ?= gatesyn lint
ELAB_OPTS = --rules chip --no-latches

SYNTH ?= gatesyn
