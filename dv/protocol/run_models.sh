#!/usr/bin/env bash
# Model-check the read-reorder and append-hazard protocol with rumur
set -euo pipefail
build=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
command -v rumur >/dev/null || { echo "rumur not installed (apt-get install rumur)"; exit 1; }
mkdir -p "$build"
status=0
for model in bmb_messages bmb_issue_pipeline; do
  rumur --deadlock-detection stuck "$here/$model.m" -o "$build/$model.c"
  gcc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread
  if timeout 300 "$build/$model" > "$build/$model.log" 2>&1 && grep -q "No error found" "$build/$model.log"; then
    echo "PASS $model $(grep -o '[0-9]* states' "$build/$model.log")"
  else
    echo "FAIL $model (see $build/$model.log)"
    status=1
  fi
done
exit $status
