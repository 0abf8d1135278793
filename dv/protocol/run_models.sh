#!/usr/bin/env bash
# Model-check the read-reorder, append-hazard and abort protocol with rumur
set -euo pipefail
build=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
command -v rumur >/dev/null || { echo "FAIL rumur not installed (apt-get install rumur)"; exit 1; }
mkdir -p "$build"

# One shared pending-append entry per page must livelock the run-ahead sequencer,
# so that variant is built from the pipeline model and has to fail its liveness check.
sed 's/SHARED_ENTRY: false;/SHARED_ENTRY: true;/' "$here/bmb_issue_pipeline.m" \
  > "$build/bmb_issue_pipeline_shared.m"
grep -q 'SHARED_ENTRY: true;' "$build/bmb_issue_pipeline_shared.m"

# name, source, expected outcome
runs=(
  "bmb_messages $here/bmb_messages.m pass"
  "bmb_issue_pipeline $here/bmb_issue_pipeline.m pass"
  "bmb_issue_pipeline_shared $build/bmb_issue_pipeline_shared.m livelock"
)

status=0
for run in "${runs[@]}"; do
  read -r name source expect <<< "$run"
  rumur --threads 2 --deadlock-detection stuck "$source" -o "$build/$name.c"
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  start=$(date +%s)
  timeout 300 "$build/$name" > "$build/$name.log" 2>&1 || true
  seconds=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states' "$build/$name.log" | tail -n 1 || true)
  if [ "$expect" = pass ] && grep -q "No error found" "$build/$name.log"; then
    echo "PASS $name: $states, $seconds s"
  elif [ "$expect" = livelock ] && grep -q 'liveness property "every descriptor retires" violated' "$build/$name.log"; then
    echo "PASS $name: livelock found as expected, $states, $seconds s"
  else
    echo "FAIL $name (see $build/$name.log)"
    status=1
  fi
done
exit $status
