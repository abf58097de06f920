#!/usr/bin/env bash
# Sorter stage unit test: run.sh BENCH SIZE, BENCH rank or merge, SIZE default or small, exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../../.."

usage() {
  echo "usage: $0 rank|merge default|small" >&2
  exit 2
}

[ $# -eq 2 ] || usage
bench=$1
size=$2
case "$bench $size" in
  "rank default") parameters=(-GN_CAND=56 -GN_KEEP=32 -GLATENCY=8) ;;
  "rank small") parameters=(-GN_CAND=14 -GN_KEEP=8 -GLATENCY=5) ;;
  "merge default") parameters=(-GSLOT_W=6 -GN_LIST=64 -GN_IN=32) ;;
  "merge small") parameters=(-GSLOT_W=4 -GN_LIST=16 -GN_IN=8) ;;
  *) usage ;;
esac

work=$(realpath -m "${BUILD_DIR:-build}")/unit/sort_${bench}_$size
mkdir -p "$work"

SIM_OPT=${SIM_OPT:--Og} BUILD_JOBS=${BUILD_JOBS:-2} dv/build_sim.sh "$work" "tb_sort_$bench" "${parameters[@]}" \
  rtl/dpf_base_pkg.sv rtl/dpf_tables_pkg.sv rtl/dpf_pkg.sv "rtl/dpf_sort_$bench.sv" \
  "dv/unit/sort_stages/tb_sort_$bench.sv"

status=0
"$work/Vtb_sort_$bench" "+seed=${SEED:-1}" +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$work/test.log" ||
  status=${PIPESTATUS[0]}
echo "sort_$bench $size: exit $status"
exit $status
