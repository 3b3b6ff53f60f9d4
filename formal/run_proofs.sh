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

status=0
for job in "$@"; do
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
      echo "formal: $file $task FAIL, known issue (${secs} s)"
    else
      echo "formal: $file $task $result, expected the known FAIL (${secs} s)"
      status=1
    fi
  elif [ "$result" = PASS ]; then
    echo "formal: $file $task PASS (${secs} s)"
  else
    echo "formal: $file $task $result (${secs} s), see $dir.log"
    status=1
  fi
done
exit $status
