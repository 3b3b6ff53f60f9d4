#!/usr/bin/env bash
# Print the versions of the tools the flow calls
for tool in poppy gatesyn laypnr eqcheck; do
  printf '%s: ' "$tool"
  "$tool" --version 2>&1 | head -n 1 || echo "not found"
done
