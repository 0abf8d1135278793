#!/usr/bin/env bash
# Build and run one unit testbench: run_unit.sh UNIT BUILD_DIR
# RTL points at the rtl/ folder to test (a mutant copy, for example).
set -euo pipefail
unit=$1
build=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
export RTL=${RTL:-$root/rtl}
dir=$root/dv/unit/$unit
mkdir -p "$build"
cd "$root"

# BMB_COVERAGE=1 adds line and user coverage, one data file per seed
coverage_build=()
if [ -n "${BMB_COVERAGE:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  rm -f "$build"/coverage_*.dat
fi

build_tb() {
  local top=$1 obj=$2
  shift 2
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
    -Wno-fatal -j "$(nproc)" -MAKEFLAGS OPT_FAST=-O1 --output-split 20000 "${coverage_build[@]}" \
    --output-split-cfuncs 500 --top-module "$top" \
    -Mdir "$obj" -o "V$top" "$@" > "$obj.log" 2>&1 || {
    grep -m5 "%Error" "$obj.log"
    echo "FAIL $unit: build"
    exit 1
  }
}

run_seeds() {
  local binary=$1 seeds=$2
  shift 2
  for seed in $seeds; do
    local dat=()
    [ -n "${BMB_COVERAGE:-}" ] && dat=("+verilator+coverage+file+$build/coverage_$(basename "$(dirname "$binary")")_$seed.dat")
    # A run passes only with a zero exit, a PASS line and no FAIL line
    if ! "$binary" "+seed=$seed" "+verilator+seed+$seed" "${dat[@]}" "$@" > "$build/run_$seed.log" 2>&1 ||
      ! grep -q "^PASS" "$build/run_$seed.log" || grep -q "FAIL" "$build/run_$seed.log"; then
      grep -m5 "FAIL\|Error" "$build/run_$seed.log"
      echo "FAIL $unit: seed $seed"
      exit 1
    fi
  done
}

case $unit in
  ram)
    for variant in behavioral macros; do
      defines=()
      [ $variant = macros ] && defines=(+define+BMB_MACROS)
      build_tb tb_bmb_ram "$build/obj_$variant" "${defines[@]}" \
        "$RTL/common/bmb_ram_sp.sv" "$RTL/common/bmb_ram_1r1w.sv" \
        "$RTL/macros/fakeram7_64x256.sv" "$RTL/macros/fakeregfile_64x64.sv" \
        "$RTL/macros/fakeregfile_32x46.sv" "$dir/tb_bmb_ram.sv"
      run_seeds "$build/obj_$variant/Vtb_bmb_ram" "1"
    done
    ;;
  quant)
    python3 "$dir/gen_vectors.py" "$build/vectors.hex"
    build_tb tb_bmb_quant "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_quant" "1 2" "+vectors=$build/vectors.hex"
    ;;
  smax)
    python3 "$dir/gen_vectors.py" "$build/vectors"
    build_tb tb_bmb_smax "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_smax" "1" "+vectors=$build/vectors"
    ;;
  sched)
    build_tb tb_bmb_sched "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_sched" "1 2 3 4 5 6 7 8"
    run_seeds "$build/obj/Vtb_bmb_sched" "9" +ready=30 +latency=10
    run_seeds "$build/obj/Vtb_bmb_sched" "10" +ready=95 +latency=300
    ;;
  rdma_kvbuf)
    # The testbench's clocked loop is one coroutine that Verilator cannot split, and fully
    # unrolled loops make it a 5 MB C++ function that takes minutes to compile
    build_tb tb_bmb_rdma_kvbuf "$build/obj" --unroll-count 4 -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_rdma_kvbuf" "1"
    ;;
  cmdq_abort)
    build_tb tb_bmb_cmdq_abort "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_cmdq_abort" "1"
    ;;
  err_record)
    build_tb tb_bmb_err_record "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_err_record" "1"
    ;;
  mac)
    # Unrolling the array's lane loops fully makes the C++ build take minutes
    build_tb tb_bmb_mac "$build/obj" --unroll-count 4 -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_mac" "1"
    ;;
  topk)
    build_tb tb_bmb_topk "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_topk" "1 2 3 4"
    ;;
  bwalk)
    build_tb tb_bmb_bwalk "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_bwalk" "1 2 3"
    run_seeds "$build/obj/Vtb_bmb_bwalk" "4" +lat_min=1 +lat_max=12 +rate_trials=2 +descs=600
    ;;
  wdma)
    build_tb tb_bmb_wdma "$build/obj" -f "$dir/files.f"
    run_seeds "$build/obj/Vtb_bmb_wdma" "1 2 3 4 5 6 7 8"
    run_seeds "$build/obj/Vtb_bmb_wdma" "9 10" +aw_waits_w
    ;;
  *)
    echo "FAIL $unit: unknown unit"
    exit 1
    ;;
esac
echo "PASS tb_bmb_$unit"
