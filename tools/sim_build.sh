#!/usr/bin/env bash
# sim_build.sh FILELIST TOP: compile and elaborate one test without running it
set -euo pipefail
command -v poppy >/dev/null || { echo "sim_build.sh: simulator not found" >&2; exit 127; }
exec poppy elab -f "$1" --top "$2"
