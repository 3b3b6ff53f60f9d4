#!/bin/sh
# Generate, build and run one model: check.sh MODEL NAME OUTDIR [CONST=VALUE...]
# Fails when the model finds an error or a deadlock, or runs past LIMIT seconds.
set -u
model=$1
name=$2
out=$3
shift 3
limit=${LIMIT:-300}
mkdir -p "$out"

# Constant overrides give the smaller configurations
src=$out/$name.m
cp "$model" "$src"
for setting in "$@"; do
  const=${setting%%=*}
  value=${setting#*=}
  grep -q "^  $const *: [0-9]*;" "$src" || { echo "$name: no constant $const"; exit 1; }
  sed -i "s/^\(  $const *: \)[0-9]*;/\1$value;/" "$src"
done

rumur --threads "${THREADS:-0}" --deadlock-detection "${DEADLOCK:-stuttering}" --pack-state off "$src" --output "$out/$name.c" || exit 1
${CC:-cc} -O2 -mcx16 -std=c11 "$out/$name.c" -o "$out/$name" -lpthread || exit 1

start=$(date +%s)
timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
rc=$?
took=$(( $(date +%s) - start ))
states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | head -n 1)
if [ $rc -eq 124 ]; then
  echo "$name: FAILED, cut after $limit s"
  exit 1
fi
if [ $rc -ne 0 ] || ! grep -q 'No error found' "$out/$name.log"; then
  grep -E 'failed|violated|error' "$out/$name.log" | head -n 3
  echo "$name: FAILED, trace in $out/$name.log"
  exit 1
fi
echo "$name: passed, $states, $took s"
