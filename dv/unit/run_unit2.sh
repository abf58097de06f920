#!/usr/bin/env bash
# Sorter and commit unit tests: run_unit2.sh sorter|commit [SEED] (exit code is the result)
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 sorter|commit [SEED]" >&2
  exit 2
fi
unit=$1
seed=${2:-1}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}
build_dir=${BUILD_DIR:-$root/build}/unit/$unit
mkdir -p "$build_dir"

for list in rtl/dpf.f rtl/dpf_chk.f; do
  if [ ! -f "$list" ]; then
    echo "ERROR: $list is missing" >&2
    exit 1
  fi
done

# Builds are redone when a source is newer than the binary
sources() {
  for list in rtl/dpf.f rtl/dpf_chk.f; do
    echo "$list"
    grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*[-+#]' -e '^[[:space:]]*//' "$list"
  done
}

build() {
  local name=$1 top=$2 bench=$3
  shift 3
  local dir=$build_dir/$name
  local binary=$dir/V$top
  local stale=0
  mkdir -p "$dir"
  if [ ! -x "$binary" ]; then
    stale=1
  else
    for file in $(sources) "$bench" "$0"; do
      if [ "$file" -nt "$binary" ]; then
        stale=1
      fi
    done
  fi
  if [ $stale -eq 1 ]; then
    echo "building $name"
    # The generated C++ is compiled without optimization: it builds several times faster and the tests
    # are short, so the slower simulation costs less than the build would.
    verilator --binary --timing --assert -O2 -j "${BUILD_JOBS:-0}" \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      --top-module "$top" "$@" \
      -f rtl/dpf.f -f rtl/dpf_chk.f "$bench" \
      --Mdir "$dir/obj" -o "$binary" >"$dir/build.log" 2>&1 || {
      tail -40 "$dir/build.log" >&2
      echo "ERROR: build of $name failed, see $dir/build.log" >&2
      return 1
    }
  fi
}

run() {
  local name=$1 binary=$2
  shift 2
  local status
  set +e
  "$binary" "$@" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$build_dir/$name.log" 2>&1
  status=$?
  set -e
  grep -E "FAIL|passed|ERROR|Error|Assertion|%" "$build_dir/$name.log" | head -60
  echo "$unit $name seed $seed: exit $status"
  return $status
}

result=0
case $unit in
  sorter)
    # sizes: default, two lanes, smallest (SORTER_SIZES narrows the list, e.g. "6 24,9 32")
    IFS=, read -ra sizes <<<"${SORTER_SIZES:-6 24,9 32,4 16,7 20}"
    for size in "${sizes[@]}"; do
      set -- $size
      name=r$1_t$2
      python3 dv/unit/sorter/gen_sorter.py --regions "$1" --tracks "$2" --seed "$seed" \
        --out "$build_dir/$name" || exit 1
      build "$name" tb_sorter dv/unit/sorter/tb_sorter.sv -GN_REGIONS="$1" -GN_TRK="$2" || {
        result=1
        continue
      }
      run "$name" "$build_dir/$name/Vtb_sorter" +stim="$build_dir/$name.stim" +exp="$build_dir/$name.exp" ||
        result=1
    done
    ;;
  commit)
    name=r6_t24
    python3 dv/unit/commit/gen_commit.py --regions 6 --seed "$seed" --out "$build_dir/$name" || exit 1
    build "$name" tb_commit dv/unit/commit/tb_commit.sv -GN_REGIONS=6 -GN_TRK=24 -GORBIT_BX=72 || exit 1
    run "$name" "$build_dir/$name/Vtb_commit" +data="$build_dir/$name.data" || result=1
    ;;
  *)
    echo "unknown unit $unit" >&2
    exit 2
    ;;
esac
exit $result
