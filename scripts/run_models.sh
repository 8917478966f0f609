#!/usr/bin/env bash
# Run the Murphi protocol models with rumur
set -euo pipefail
out=$1
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
status=0
for model in srr_protocol srr_pipeline; do
  echo "model: $model"
  rumur --output "$out/$model.c" "$root/model/$model.m"
  gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1 \
     && grep -q "No error found" "$out/$model.log"; then
    grep -E "states,.*rules fired" "$out/$model.log" | sed "s/^\s*/model: $model: /"
  else
    echo "model: $model FAILED or ran past 300 s (see $out/$model.log)"
    grep -E "failed|error" "$out/$model.log" | head -5 || true
    status=1
  fi
done
exit $status
