#!/usr/bin/env bash
# Runs the SymbiYosys proofs and covers, and the same properties as SVA in Verilator
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
mkdir -p "$1"
build="$(cd "$1" && pwd)"

# name, sby file, task, what a pass means
runs=(
  "rob_ids bmb_rob ids unbounded (k-induction)"
  "rob_all bmb_rob all unbounded (k-induction)"
  "kvbuf bmb_kvbuf prove unbounded (k-induction)"
  "kvbuf_shared bmb_kvbuf_shared prove unbounded (k-induction)"
  "pend bmb_pend bmc bounded, depth 16"
  "topk bmb_topk prove unbounded (k-induction)"
  "rob_cover bmb_rob cover every cover reached"
  "kvbuf_cover bmb_kvbuf cover every cover reached"
  "kvbuf_shared_cover bmb_kvbuf_shared cover every cover reached"
  "pend_cover bmb_pend cover every cover reached"
  "topk_cover bmb_topk cover every cover reached"
)

# Proofs run two at a time, each in its own folder, because the machines are shared
jobs_max=${FORMAL_JOBS:-2}

run_sby() {
  local name=$1 file=$2 task=$3
  local start
  start=$(date +%s)
  rm -rf "${build:?}/$name"
  (cd "$here" && sby -f -d "$build/$name" "$file.sby" "$task") > "$build/$name.log" 2>&1
  echo $(( $(date +%s) - start )) > "$build/$name.time"
}

run_all_sby() {
  for run in "${runs[@]}"; do
    read -r name file task _ <<< "$run"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
      wait -n
    done
    run_sby "$name" "$file" "$task" &
  done
  wait
}

run_all_sby &
sby_pid=$!

# Same properties as concurrent SVA under random stimulus
sim="$build/sva_sim"
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -j 2 \
  -Mdir "$sim" --top-module tb_bmb_formal \
  "$root/rtl/bmb_pkg.sv" "$root/rtl/bmb_sched_pkg.sv" "$root/rtl/common/bmb_ram_sp.sv" \
  "$root/rtl/bmb_rdma.sv" "$root/rtl/bmb_kvbuf.sv" "$root/rtl/bmb_sched_fifo.sv" \
  "$root/rtl/bmb_sched_seq.sv" "$root/rtl/bmb_sched_pend.sv" "$root/rtl/bmb_sched_burst.sv" \
  "$root/rtl/bmb_topk.sv" "$here/bmb_rob_formal.sv" "$here/bmb_kvbuf_formal.sv" \
  "$here/bmb_pend_formal.sv" "$here/bmb_topk_formal.sv" "$here/tb_bmb_formal.sv" > "$build/sva_sim.log" 2>&1 &&
  "$sim/Vtb_bmb_formal" +seed=1 >> "$build/sva_sim.log" 2>&1
sim_status=$?

wait "$sby_pid"

# An undecided or errored proof counts as a failure
failed=0
for run in "${runs[@]}"; do
  read -r name file task label <<< "$run"
  status=$(grep -o 'DONE ([A-Z]*' "$build/$name.log" | tail -n 1 | cut -d'(' -f2)
  if [ "$status" = "PASS" ]; then
    echo "PASS $name: $label ($(cat "$build/$name.time") s)"
  else
    echo "FAIL $name: ${status:-no result}, see $build/$name.log"
    failed=1
  fi
done

if [ $sim_status -eq 0 ] && grep -q "^PASS tb_bmb_formal" "$build/sva_sim.log"; then
  echo "PASS sva_sim: $(grep '^tb_bmb_formal:' "$build/sva_sim.log")"
else
  echo "FAIL sva_sim: see $build/sva_sim.log"
  failed=1
fi

exit $failed
