#!/usr/bin/env bash
# Model-check the ordering protocol: rumur, cc -O2 -mcx16, run each model.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_BUILD:-${TMPDIR:-/tmp}/obl_murphi}
mkdir -p "$out"

for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found (apt-get install rumur gcc)" >&2
    exit 1
  fi
done

status=0
for model in obl_order_msg obl_commit_pipe; do
  log=$out/$model.log
  rumur "$here/$model.m" --output "$out/$model.c"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  start=$(date +%s)
  if "$out/$model" >"$log" 2>&1 && grep -q "No error found" "$log"; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$log" | tail -1)
  echo "$model: $result ($states, $(( $(date +%s) - start ))s wall), log $log"
done
exit $status
