#!/usr/bin/env bash
# run_proofs.sh OUT JOB... : run proof jobs (file:task, or file:task:known)
# and fail on anything but the expected result
set -u
out=$1
shift
# Reduced HopID count for the credit and path table proofs, at the path
# their .sby files name
pkg=build/formal/pkg
mkdir -p "$out" "$pkg"
sed 's/NumHopIds = 128;/NumHopIds = 3;/' rtl/pkg/hu_pkg.sv >"$pkg/hu_pkg.sv"
if ! grep -q 'NumHopIds = 3;' "$pkg/hu_pkg.sv"; then
  echo "formal: could not reduce NumHopIds in hu_pkg" >&2
  exit 1
fi

# One proof job; its verdict goes to its own file so that jobs can run side
# by side
run_job() {
  local job=$1 file task known dir start code result secs
  IFS=: read -r file task known <<<"$job"
  dir="$out/${file}_${task}"
  start=$(date +%s)
  timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$dir" "formal/$file.sby" "$task" >"$dir.log" 2>&1
  code=$?
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir.log" | tail -n 1)
  [ $code -eq 124 ] && result=TIMEOUT
  [ -z "$result" ] && result=ERROR
  secs=$(($(date +%s) - start))
  if [ -n "$known" ]; then
    if [ "$result" = FAIL ]; then
      echo "formal: $file $task FAIL, known issue (${secs} s)" >"$dir.verdict"
    else
      echo "formal: $file $task $result, expected the known FAIL (${secs} s)" >"$dir.verdict"
      echo failed >>"$dir.verdict"
    fi
  elif [ "$result" = PASS ]; then
    echo "formal: $file $task PASS (${secs} s)" >"$dir.verdict"
  else
    echo "formal: $file $task $result (${secs} s), see $dir.log" >"$dir.verdict"
    echo failed >>"$dir.verdict"
  fi
}

jobs_max=${FORMAL_JOBS:-$(nproc)}
for job in "$@"; do
  IFS=: read -r file task _ <<<"$job"
  rm -f "$out/${file}_${task}.verdict"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n; done
  run_job "$job" &
done
wait

# A job that left no verdict did not run to its end, which is a failure
status=0
for job in "$@"; do
  IFS=: read -r file task _ <<<"$job"
  verdict="$out/${file}_${task}.verdict"
  if [ ! -s "$verdict" ]; then
    echo "formal: $file $task left no verdict"
    status=1
    continue
  fi
  head -n 1 "$verdict"
  grep -q '^failed$' "$verdict" && status=1
done
exit $status
